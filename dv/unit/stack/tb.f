rtl/yws_pkg.sv
rtl/yws_ram_1rw.sv
rtl/yws_stack.sv
rtl/chk/yws_ram_1rw_chk.sv
rtl/chk/yws_stack_chk.sv
dv/unit/stack/tb_stack.sv
