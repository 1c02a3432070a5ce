[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DYWS_NUM_WARPS=2 -DYWS_NUM_LANES=4 yws_pkg.sv yws_lowest_set.sv yws_fifo.sv yws_writeback.sv yws_fv_writeback.sv --top yws_fv_writeback
prep -top yws_fv_writeback

[files]
../../rtl/yws_pkg.sv
../../rtl/yws_lowest_set.sv
../../rtl/yws_fifo.sv
../../rtl/yws_writeback.sv
yws_fv_writeback.sv
