rtl/l1/yws_l1_pkg.sv
rtl/yws_fifo.sv
rtl/yws_lowest_set.sv
rtl/l1/yws_l1_resp.sv
rtl/l1/chk/yws_l1_resp_chk.sv
dv/l1/unit/resp/tb_l1_resp.sv
