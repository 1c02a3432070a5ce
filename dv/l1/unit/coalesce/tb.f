rtl/l1/yws_l1_pkg.sv
rtl/yws_fifo.sv
rtl/yws_lowest_set.sv
rtl/l1/yws_l1_store_route.sv
rtl/l1/yws_l1_coalesce.sv
rtl/l1/chk/yws_l1_coalesce_chk.sv
dv/l1/unit/coalesce/tb_l1_coalesce.sv
