rtl/ksv_pkg.sv
rtl/ksv_regs_pkg.sv
rtl/ksv_fifo.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_regs_perf.sv
rtl/ksv_regs_seq.sv
rtl/ksv_regs.sv
dv/tb/ksv_reg_defs_pkg.sv
dv/tb/ksv_reg_sweep.sv
dv/unit/ksv_regs/tb_apb_if.sv
dv/unit/ksv_regs/tb_apb_host.sv
dv/unit/ksv_regs/tb_ksv_regs.sv
-y rtl/macros
