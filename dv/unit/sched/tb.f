rtl/yws_pkg.sv
rtl/yws_age_matrix.sv
rtl/yws_lowest_set.sv
rtl/yws_sched.sv
rtl/chk/yws_sched_chk.sv
dv/unit/sched/tb_sched.sv
