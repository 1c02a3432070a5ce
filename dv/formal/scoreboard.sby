[tasks]
release
issue

[options]
mode prove
issue: depth 3

[engines]
release: abc pdr
issue: smtbmc bitwuzla

[script]
release: read_slang -DYWS_NUM_WARPS=2 -DYWS_NUM_LANES=4 yws_pkg.sv yws_scoreboard.sv yws_fv_scoreboard.sv --top yws_fv_scoreboard
issue: read_slang -DYWS_NUM_WARPS=2 -DYWS_NUM_LANES=4 -DYWS_FV_ISSUE yws_pkg.sv yws_scoreboard.sv yws_fv_scoreboard.sv --top yws_fv_scoreboard
prep -top yws_fv_scoreboard

[files]
../../rtl/yws_pkg.sv
../../rtl/yws_scoreboard.sv
yws_fv_scoreboard.sv
