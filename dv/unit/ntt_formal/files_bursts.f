rtl/ksv_lint.vlt
rtl/ksv_ntt_pkg.sv
rtl/ksv_ntt_bursts.sv
formal/ksv_fv_bursts_check.sv
formal/ksv_fv_bursts.sv
dv/unit/ntt_formal/tb_ksv_fv_bursts.sv
