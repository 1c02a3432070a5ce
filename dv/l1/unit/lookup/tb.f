rtl/l1/yws_l1_pkg.sv
rtl/yws_lowest_set.sv
rtl/yws_ram_1r1w.sv
rtl/l1/yws_l1_tag.sv
rtl/l1/yws_l1_prt.sv
rtl/l1/yws_l1_lookup.sv
rtl/chk/yws_ram_1r1w_chk.sv
rtl/l1/chk/yws_l1_tag_chk.sv
rtl/l1/chk/yws_l1_prt_chk.sv
dv/l1/unit/lookup/tb_l1_lookup_model.sv
dv/l1/unit/lookup/tb_l1_lookup.sv
