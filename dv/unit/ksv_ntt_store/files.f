rtl/ksv_lint.vlt
rtl/ksv_pkg.sv
rtl/ksv_ntt_pkg.sv
rtl/ksv_fifo.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_ntt_bursts.sv
rtl/ksv_ntt_store_beats.sv
rtl/ksv_ntt_store.sv
dv/unit/ksv_ntt_load/tb_ntt_xfer_pkg.sv
dv/unit/ksv_ntt_store/tb_ksv_ntt_store.sv
-y rtl/macros
-f formal/ksv_fv_ntt.f
