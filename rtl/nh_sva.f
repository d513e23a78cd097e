sva/nh_co_sva.sv
sva/nh_ct_sva.sv
sva/nh_gs_sva.sv
sva/nh_ig_sva.sv
sva/nh_rg_sva.sv
sva/nh_ro_sva.sv
sva/nh_sc_sva.sv
sva/nh_dc_sva.sv
