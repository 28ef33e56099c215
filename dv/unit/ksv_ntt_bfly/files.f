rtl/ksv_lint.vlt
rtl/ksv_pkg.sv
rtl/ksv_ntt_pkg.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_ram_1rw.sv
rtl/ksv_modadd.sv
rtl/ksv_modsub.sv
rtl/ksv_mont.sv
rtl/ksv_mont_iter.sv
rtl/ksv_ntt_mul.sv
rtl/ksv_ntt_tile.sv
rtl/ksv_ntt_bfly.sv
dv/tb/ksv_ntt_model_pkg.sv
dv/unit/ksv_ntt_bfly/tb_ksv_ntt_bfly.sv
-y rtl
-y rtl/macros
