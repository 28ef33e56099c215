rtl/ksv_lint.vlt
rtl/ksv_ntt_pkg.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_ntt_tile.sv
dv/unit/ksv_ntt_tile/tb_ksv_ntt_tile.sv
-y rtl/macros
