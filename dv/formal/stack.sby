[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DYWS_NUM_WARPS=2 -DYWS_NUM_LANES=4 yws_pkg.sv yws_ram_1rw_fv.sv yws_stack.sv yws_fv_stack.sv --top yws_fv_stack
prep -top yws_fv_stack

[files]
../../rtl/yws_pkg.sv
../../rtl/yws_stack.sv
yws_ram_1rw_fv.sv
yws_fv_stack.sv
