rtl/chk/yws_ram_1rw_chk.sv
rtl/chk/yws_ram_1r1w_chk.sv
