rtl/l1/yws_l1_pkg.sv
rtl/yws_fifo.sv
rtl/l1/yws_l1_mem.sv
rtl/l1/chk/yws_l1_mem_chk.sv
dv/l1/unit/mem/tb_l1_mem.sv
