[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DYWS_NUM_WARPS=2 -DYWS_NUM_LANES=4 yws_pkg.sv yws_lowest_set.sv yws_warp_ctrl.sv yws_fv_warp_ctrl.sv --top yws_fv_warp_ctrl
prep -top yws_fv_warp_ctrl

[files]
../../rtl/yws_pkg.sv
../../rtl/yws_lowest_set.sv
../../rtl/yws_warp_ctrl.sv
yws_fv_warp_ctrl.sv
