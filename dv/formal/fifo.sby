[options]
mode prove

[engines]
abc pdr

[script]
read_slang yws_fifo.sv yws_fv_fifo.sv --top yws_fv_fifo
prep -top yws_fv_fifo

[files]
../../rtl/yws_fifo.sv
yws_fv_fifo.sv
