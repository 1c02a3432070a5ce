[tasks]
lists
lines
turns
lines_16
turns_16
waiters_16
unique_16
entries_16
unit_16
lines_32
turns_32
waiters_32
unique_32
entries_32
unit_32

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
lists: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=4 -DYWS_L1_PRT_WAITERS=8 -DYWS_FV_PRT_LISTS yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
lines: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=4 -DYWS_L1_PRT_WAITERS=8 -DYWS_FV_PRT_LINES yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
turns: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=4 -DYWS_L1_PRT_WAITERS=8 -DYWS_FV_PRT_TURNS yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
lines_16: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=16 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_LINE_PAIR yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
turns_16: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=16 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_TURNS yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
waiters_16: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=16 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_SPLIT -DYWS_FV_PRT_WAITER yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
unique_16: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=16 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_SPLIT -DYWS_FV_PRT_UNIQUE yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
entries_16: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=16 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_SPLIT -DYWS_FV_PRT_ENTRY yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
unit_16: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=16 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_SPLIT -DYWS_FV_PRT_UNIT yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
lines_32: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=32 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_LINE_PAIR yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
turns_32: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=32 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_TURNS yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
waiters_32: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=32 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_SPLIT -DYWS_FV_PRT_WAITER yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
unique_32: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=32 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_SPLIT -DYWS_FV_PRT_UNIQUE yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
entries_32: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=32 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_SPLIT -DYWS_FV_PRT_ENTRY yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
unit_32: read_slang -DYWS_NUM_LANES=4 -DYWS_L1_PRT_ENTRIES=32 -DYWS_L1_PRT_WAITERS=64 -DYWS_FV_PRT_SPLIT -DYWS_FV_PRT_UNIT yws_l1_pkg.sv yws_lowest_set.sv yws_ram_1r1w.sv yws_l1_prt.sv yws_fv_l1_prt.sv --top yws_fv_l1_prt
prep -top yws_fv_l1_prt

[files]
../../rtl/l1/yws_l1_pkg.sv
../../rtl/yws_lowest_set.sv
../../rtl/yws_ram_1r1w.sv
../../rtl/l1/yws_l1_prt.sv
yws_fv_l1_prt.sv
