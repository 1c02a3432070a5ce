[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DYWS_NUM_LANES=4 yws_l1_pkg.sv yws_lowest_set.sv yws_l1_tag.sv yws_fv_l1_tag.sv --top yws_fv_l1_tag
prep -top yws_fv_l1_tag

[files]
../../rtl/l1/yws_l1_pkg.sv
../../rtl/yws_lowest_set.sv
../../rtl/l1/yws_l1_tag.sv
yws_fv_l1_tag.sv
