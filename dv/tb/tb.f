dv/model/yws_isa_pkg.sv
dv/model/yws_model_pkg.sv
dv/model/yws_prog_pkg.sv
dv/tb/yws_tb_pkg.sv
dv/tb/yws_fetch_bfm.sv
dv/tb/yws_alu_bfm.sv
dv/tb/yws_sfu_bfm.sv
dv/tb/yws_ldst_bfm.sv
dv/tb/yws_cta_bfm.sv
dv/tb/yws_apb_bfm.sv
dv/tests/yws_tests.sv
dv/tb/tb_top.sv
