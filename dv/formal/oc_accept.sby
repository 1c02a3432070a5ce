[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DYWS_NUM_WARPS=2 -DYWS_NUM_LANES=4 yws_pkg.sv yws_oc_accept.sv yws_fv_oc_accept.sv --top yws_fv_oc_accept
prep -top yws_fv_oc_accept

[files]
../../rtl/yws_pkg.sv
../../rtl/yws_oc_accept.sv
yws_fv_oc_accept.sv
