+incdir+include
common/nh_rst_sync.v
common/nh_rst_release.v
common/nh_fifo.v
common/nh_ram_sp.v
common/nh_ram_1r1w.v
macros/fakeram7_64x256.v
macros/fakeram7_256x256.v
macros/fakeregfile_32x46.v
macros/fakeregfile_128x64.v
-F nh_gs.f
-F nh_co.f
-F nh_ig.f
-F nh_dc.f
-F nh_ct.f
-F nh_sc.f
-F nh_ro.f
-F nh_rg.f
nh_top.v
