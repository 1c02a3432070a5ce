[tasks]
count
order

[options]
mode prove
order: depth 2

[engines]
count: abc pdr
order: smtbmc bitwuzla

[script]
count: read_slang yws_l1_pkg.sv yws_fifo.sv yws_l1_mem.sv yws_fv_l1_mem.sv --top yws_fv_l1_mem
order: read_slang -DYWS_FV_ORDER yws_l1_pkg.sv yws_fifo.sv yws_l1_mem.sv yws_fv_l1_mem.sv --top yws_fv_l1_mem
prep -top yws_fv_l1_mem

[files]
../../rtl/l1/yws_l1_pkg.sv
../../rtl/yws_fifo.sv
../../rtl/l1/yws_l1_mem.sv
yws_fv_l1_mem.sv
