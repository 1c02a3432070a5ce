rtl/yws_pkg.sv
rtl/yws_age_matrix.sv
rtl/yws_lowest_set.sv
rtl/yws_ram_1rw.sv
rtl/yws_rf_bank.sv
rtl/yws_regfile.sv
rtl/yws_oc_alloc.sv
rtl/yws_oc_units.sv
rtl/yws_oc_bank_arb.sv
rtl/yws_oc_xbar.sv
rtl/yws_oc_dispatch.sv
rtl/yws_oc_accept.sv
rtl/yws_oc_credit.sv
rtl/yws_oc_status.sv
rtl/yws_collector.sv
rtl/chk/yws_collector_chk.sv
rtl/chk/yws_regfile_chk.sv
dv/unit/collector/tb_collector_env.sv
dv/unit/collector/tb_collector.sv
