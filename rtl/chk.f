rtl/chk/yws_collector_chk.sv
rtl/chk/yws_csr_chk.sv
rtl/chk/yws_ibuf_chk.sv
rtl/chk/yws_ram_1rw_chk.sv
rtl/chk/yws_regfile_chk.sv
rtl/chk/yws_sched_chk.sv
rtl/chk/yws_scoreboard_chk.sv
rtl/chk/yws_stack_chk.sv
rtl/chk/yws_warp_ctrl_chk.sv
rtl/chk/yws_writeback_chk.sv
