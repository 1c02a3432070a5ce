[tasks]
lists
lines
turns

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
lists: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=4 -DYWS_L1_PRT_WAITERS=8 -DYWS_FV_PRT_LISTS yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
lines: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=4 -DYWS_L1_PRT_WAITERS=8 -DYWS_FV_PRT_LINES yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
turns: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=4 -DYWS_L1_PRT_WAITERS=8 -DYWS_FV_PRT_TURNS yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
prep -top yws_fv_l1_prt

[files]
../../rtl/l1/yws_l1_pkg.sv
../../rtl/yws_lowest_set.sv
../../rtl/yws_ram_1r1w.sv
../../rtl/l1/yws_l1_prt.sv
yws_fv_l1_prt.sv
