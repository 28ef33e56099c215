rtl/ksv_lint.vlt
rtl/ksv_modsub.sv
dv/unit/ksv_modsub/tb_ksv_modsub.sv
