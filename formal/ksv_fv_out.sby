[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_out -f files.f
prep -top ksv_fv_out
memory_map
opt -fast

[files]
../rtl/ksv_pkg.sv
../rtl/ksv_ram_1r1w.sv
../rtl/ksv_reg_slice.sv
../rtl/ksv_out_stream.sv
../rtl/ksv_out.sv
ksv_fv_out_check.sv
ksv_fv_out.sv

[file files.f]
ksv_pkg.sv
ksv_ram_1r1w.sv
ksv_reg_slice.sv
ksv_out_stream.sv
ksv_out.sv
ksv_fv_out_check.sv
ksv_fv_out.sv
