rtl/ksv_lint.vlt
rtl/ksv_pkg.sv
rtl/ksv_small_mul.sv
rtl/ksv_small.sv
dv/unit/ksv_small/tb_ksv_small.sv
