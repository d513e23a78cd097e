[tasks]
prove
control

[options]
prove: mode prove
control: mode bmc
control: depth 12
control: expect fail

[engines]
prove: abc pdr
control: smtbmc yices

[script]
prove: read -formal nh_rg_cnt.v nh_rg_cnt_check.sv
control: read -formal -DCONTROL nh_rg_cnt.v nh_rg_cnt_check.sv
prep -top nh_rg_cnt_check

[files]
../../../rtl/rg/nh_rg_cnt.v
nh_rg_cnt_check.sv
