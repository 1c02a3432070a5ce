rtl/yws_pkg.sv
rtl/yws_reset_sync.sv
rtl/yws_ram_1rw.sv
rtl/yws_fifo.sv
rtl/yws_age_matrix.sv
rtl/yws_lowest_set.sv
rtl/yws_ibuf.sv
rtl/yws_scoreboard.sv
rtl/yws_stack.sv
rtl/yws_sched.sv
rtl/yws_warp_ctrl.sv
rtl/yws_oc_alloc.sv
rtl/yws_oc_units.sv
rtl/yws_oc_bank_arb.sv
rtl/yws_oc_xbar.sv
rtl/yws_oc_credit.sv
rtl/yws_oc_accept.sv
rtl/yws_oc_dispatch.sv
rtl/yws_oc_status.sv
rtl/yws_collector.sv
rtl/yws_rf_bank.sv
rtl/yws_regfile.sv
rtl/yws_writeback.sv
rtl/yws_csr.sv
rtl/yws_top.sv
rtl/yws_single.sv
rtl/yws_dual.sv
