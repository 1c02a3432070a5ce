rtl/yws_pkg.sv
rtl/yws_lowest_set.sv
rtl/yws_ibuf.sv
rtl/chk/yws_ibuf_chk.sv
dv/unit/ibuf/tb_ibuf.sv
