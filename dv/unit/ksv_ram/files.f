rtl/ksv_lint.vlt
rtl/ksv_ram_1r1w.sv
rtl/ksv_ram_1rw.sv
-y rtl/macros
dv/unit/ksv_ram/tb_ram_1r1w_check.sv
dv/unit/ksv_ram/tb_ram_1rw_check.sv
dv/unit/ksv_ram/tb_ksv_ram.sv
