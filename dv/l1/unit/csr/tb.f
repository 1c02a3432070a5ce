rtl/l1/yws_l1_pkg.sv
rtl/l1/yws_l1_csr.sv
rtl/l1/chk/yws_l1_csr_chk.sv
dv/l1/unit/csr/tb_l1_csr.sv
