rtl/yws_pkg.sv
dv/model/yws_isa_pkg.sv
dv/model/yws_model_pkg.sv
dv/model/yws_prog_pkg.sv
dv/unit/model/tb_model.sv
