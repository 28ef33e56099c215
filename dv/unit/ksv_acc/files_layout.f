rtl/ksv_lint.vlt
rtl/ksv_pkg.sv
rtl/ksv_fifo.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_rr_arb.sv
rtl/ksv_reg_slice.sv
rtl/ksv_modadd.sv
rtl/ksv_acc_intake.sv
rtl/ksv_acc_rows.sv
rtl/ksv_acc_lanes.sv
rtl/ksv_acc_loop.sv
rtl/ksv_acc.sv
syn/layout/ksv_acc_layout_pkg.sv
dv/unit/ksv_acc/tb_ksv_acc.sv
-y rtl/macros
