rtl/chk/yws_ram_1rw_chk.sv
rtl/chk/yws_ram_1r1w_chk.sv
rtl/l1/chk/yws_l1_data_chk.sv
rtl/l1/chk/yws_l1_mem_chk.sv
rtl/l1/chk/yws_l1_coalesce_chk.sv
rtl/l1/chk/yws_l1_req_chk.sv
rtl/l1/chk/yws_l1_resp_chk.sv
rtl/l1/chk/yws_l1_tag_chk.sv
rtl/l1/chk/yws_l1_prt_chk.sv
rtl/l1/chk/yws_l1_csr_chk.sv
rtl/l1/chk/yws_l1_chk.sv
