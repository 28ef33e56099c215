rtl/ksv_lint.vlt
rtl/ksv_pkg.sv
rtl/ksv_ntt_pkg.sv
rtl/ksv_ram_1rw.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_fifo.sv
rtl/ksv_reg_slice.sv
rtl/ksv_mont.sv
rtl/ksv_mont_iter.sv
rtl/ksv_ntt_mul.sv
rtl/ksv_ntt_twiddle.sv
dv/tb/ksv_ntt_model_pkg.sv
dv/unit/ksv_ntt_twiddle/tb_ksv_ntt_twiddle.sv
-y rtl
-y rtl/macros
-f formal/ksv_fv_ntt.f
