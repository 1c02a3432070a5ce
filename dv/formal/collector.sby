[tasks]
single
dual

[options]
mode prove

[engines]
abc pdr

[script]
single: read_slang -DYWS_NUM_WARPS=2 -DYWS_NUM_LANES=4 -DYWS_FV_NUM_SCHED=1 yws_pkg.sv yws_age_matrix.sv yws_lowest_set.sv yws_oc_alloc.sv yws_oc_units.sv yws_oc_bank_arb.sv yws_oc_xbar.sv yws_oc_credit.sv yws_oc_accept.sv yws_oc_dispatch.sv yws_oc_status.sv yws_collector.sv yws_fv_collector.sv --top yws_fv_collector
dual: read_slang -DYWS_NUM_WARPS=2 -DYWS_NUM_LANES=4 -DYWS_FV_NUM_SCHED=2 yws_pkg.sv yws_age_matrix.sv yws_lowest_set.sv yws_oc_alloc.sv yws_oc_units.sv yws_oc_bank_arb.sv yws_oc_xbar.sv yws_oc_credit.sv yws_oc_accept.sv yws_oc_dispatch.sv yws_oc_status.sv yws_collector.sv yws_fv_collector.sv --top yws_fv_collector
prep -top yws_fv_collector

[files]
../../rtl/yws_pkg.sv
../../rtl/yws_age_matrix.sv
../../rtl/yws_lowest_set.sv
../../rtl/yws_oc_alloc.sv
../../rtl/yws_oc_units.sv
../../rtl/yws_oc_bank_arb.sv
../../rtl/yws_oc_xbar.sv
../../rtl/yws_oc_credit.sv
../../rtl/yws_oc_accept.sv
../../rtl/yws_oc_dispatch.sv
../../rtl/yws_oc_status.sv
../../rtl/yws_collector.sv
yws_fv_collector.sv
