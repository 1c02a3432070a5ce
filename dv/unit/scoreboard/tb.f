rtl/yws_pkg.sv
rtl/yws_scoreboard.sv
rtl/chk/yws_scoreboard_chk.sv
dv/unit/scoreboard/tb_scoreboard.sv
