rg/nh_rg_cnt.v
rg/nh_rg_field.v
rg/nh_rg_onu.v
rg/nh_rg.v
