[tasks]
order
values
release
cover

[options]
order: mode prove
order: depth 4
values: mode prove
values: depth 2
release: mode bmc
release: depth 14
cover: mode cover
cover: depth 13

[engines]
order: smtbmc yices
values: smtbmc bitwuzla
release: smtbmc bitwuzla
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_rows -G Values=0 -G Release=0 -G Progress=0 -f files.f
values: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_rows -G Order=0 -G Release=0 -G Progress=0 -f files.f
release: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_rows -G Order=0 -G Values=0 -G Progress=0 -G Strengthen=0 -f files.f
cover: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_rows -G Order=0 -G Values=0 -G Release=0 -G Progress=0 -f files.f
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
ksv_fv_acc_check.sv
ksv_fv_rows.sv

[file files.f]
ksv_pkg.sv
ksv_fifo.sv
ksv_ram_1r1w.sv
ksv_rr_arb.sv
ksv_reg_slice.sv
ksv_modadd.sv
ksv_acc_intake.sv
ksv_acc_rows.sv
ksv_acc_lanes.sv
ksv_acc_loop.sv
ksv_acc.sv
ksv_fv_acc_check.sv
ksv_fv_rows.sv
