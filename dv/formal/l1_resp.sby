[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DYWS_NUM_LANES=2 yws_l1_pkg.sv yws_fifo.sv yws_lowest_set.sv yws_l1_resp.sv yws_fv_l1_resp.sv --top yws_fv_l1_resp
prep -top yws_fv_l1_resp

[files]
../../rtl/l1/yws_l1_pkg.sv
../../rtl/yws_fifo.sv
../../rtl/yws_lowest_set.sv
../../rtl/l1/yws_l1_resp.sv
yws_fv_l1_resp.sv
