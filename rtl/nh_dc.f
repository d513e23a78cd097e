+incdir+include
dc/nh_dc_sum.v
dc/nh_dc_col.v
dc/nh_dc_cnode.v
dc/nh_dc_cng.v
dc/nh_dc_msg.v
dc/nh_dc_ctl.v
dc/nh_dc_load.v
dc/nh_dc_unload.v
dc/nh_dc.v
