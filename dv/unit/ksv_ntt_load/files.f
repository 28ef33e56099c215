rtl/ksv_lint.vlt
rtl/ksv_pkg.sv
rtl/ksv_ntt_pkg.sv
rtl/ksv_fifo.sv
rtl/ksv_reg_slice.sv
rtl/ksv_ntt_bursts.sv
rtl/ksv_ntt_load.sv
dv/unit/ksv_ntt_load/tb_ntt_xfer_pkg.sv
dv/unit/ksv_ntt_load/tb_ksv_ntt_load.sv
-f formal/ksv_fv_ntt.f
