rtl/ksv_lint.vlt
rtl/ksv_pkg.sv
rtl/ksv_ntt_pkg.sv
rtl/ksv_fifo.sv
rtl/ksv_credit.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_ntt_queue.sv
rtl/ksv_mont_iter.sv
rtl/ksv_mont.sv
rtl/ksv_ntt_mul.sv
rtl/ksv_ntt_scale.sv
dv/unit/ksv_ntt_scale/tb_ksv_ntt_scale.sv
-y rtl/macros
-f formal/ksv_fv_ntt.f
