rtl/l1/yws_l1_pkg.sv
rtl/yws_reset_sync.sv
rtl/yws_ram_1rw.sv
rtl/yws_fifo.sv
rtl/yws_lowest_set.sv
rtl/yws_ram_1r1w.sv
rtl/l1/yws_l1_store_route.sv
rtl/l1/yws_l1_req.sv
rtl/l1/yws_l1_coalesce.sv
rtl/l1/yws_l1_tag.sv
rtl/l1/yws_l1_prt.sv
rtl/l1/yws_l1_lookup.sv
rtl/l1/yws_l1_data.sv
rtl/l1/yws_l1_mem.sv
rtl/l1/yws_l1_resp.sv
rtl/l1/yws_l1_csr.sv
rtl/l1/yws_l1.sv
