rtl/yws_ram_1r1w.sv
rtl/chk/yws_ram_1r1w_chk.sv
dv/tb/fakeregfile_64x64.sv
dv/l1/unit/ram_1r1w/tb_l1_ram_1r1w.sv
