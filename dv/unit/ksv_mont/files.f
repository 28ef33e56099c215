rtl/ksv_lint.vlt
rtl/ksv_pkg.sv
rtl/ksv_mont_iter.sv
rtl/ksv_mont.sv
dv/unit/ksv_mont/tb_ksv_mont.sv
