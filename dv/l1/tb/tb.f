+incdir+dv/l1/tests
dv/l1/model/yws_l1_model_pkg.sv
dv/l1/tb/yws_l1_tb_pkg.sv
dv/l1/tb/yws_l1_requester_bfm.sv
dv/l1/tb/yws_l1_mem_bfm.sv
dv/l1/tb/yws_l1_window_bfm.sv
dv/tb/yws_apb_bfm.sv
dv/l1/tb/tb_l1.sv
