rtl/ksv_lint.vlt
rtl/ksv_modadd.sv
dv/unit/ksv_modadd/tb_ksv_modadd.sv
