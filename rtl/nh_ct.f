+incdir+include
ct/nh_ct_rot.v
ct/nh_ct.v
