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
formal/ksv_fv_acc_check.sv
formal/ksv_fv_rows.sv
dv/unit/formal/tb_ksv_fv_rows.sv
