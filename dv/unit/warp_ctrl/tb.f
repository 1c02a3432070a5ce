rtl/yws_pkg.sv
rtl/yws_lowest_set.sv
rtl/yws_warp_ctrl.sv
rtl/chk/yws_warp_ctrl_chk.sv
dv/unit/warp_ctrl/tb_warp_ctrl.sv
