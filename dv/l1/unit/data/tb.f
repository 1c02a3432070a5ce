rtl/l1/yws_l1_pkg.sv
rtl/yws_ram_1rw.sv
rtl/l1/yws_l1_data.sv
rtl/chk/yws_ram_1rw_chk.sv
rtl/l1/chk/yws_l1_data_chk.sv
dv/tb/fakeram7_256x32.sv
dv/l1/unit/data/tb_l1_data.sv
