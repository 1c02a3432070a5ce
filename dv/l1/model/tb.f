rtl/l1/yws_l1_pkg.sv
dv/l1/model/yws_l1_model_pkg.sv
dv/l1/model/tb_l1_model.sv
