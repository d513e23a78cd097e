sc/nh_sc_drr.v
sc/nh_sc.v
