[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 18

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_rows ksv_pkg.sv ksv_fifo.sv ksv_ram_1r1w.sv ksv_rr_arb.sv ksv_reg_slice.sv ksv_modadd.sv ksv_acc_intake.sv ksv_acc_rows.sv ksv_acc_lanes.sv ksv_acc_loop.sv ksv_acc.sv ksv_fv_rows.sv
prep -top ksv_fv_rows

[files]
../rtl/ksv_pkg.sv
../rtl/ksv_fifo.sv
../rtl/ksv_ram_1r1w.sv
../rtl/ksv_rr_arb.sv
../rtl/ksv_reg_slice.sv
../rtl/ksv_modadd.sv
../rtl/ksv_acc_intake.sv
../rtl/ksv_acc_rows.sv
../rtl/ksv_acc_lanes.sv
../rtl/ksv_acc_loop.sv
../rtl/ksv_acc.sv
ksv_fv_rows.sv
