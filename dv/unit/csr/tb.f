rtl/yws_pkg.sv
rtl/yws_csr.sv
rtl/chk/yws_csr_chk.sv
dv/unit/csr/tb_csr.sv
