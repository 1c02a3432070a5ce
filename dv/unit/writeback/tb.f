rtl/yws_pkg.sv
rtl/yws_fifo.sv
rtl/yws_lowest_set.sv
rtl/yws_writeback.sv
rtl/chk/yws_writeback_chk.sv
dv/unit/writeback/tb_writeback.sv
