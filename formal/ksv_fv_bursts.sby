[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_bursts -f files.f
prep -top ksv_fv_bursts
opt -fast

[files]
../rtl/ksv_ntt_pkg.sv
../rtl/ksv_ntt_bursts.sv
ksv_fv_bursts_check.sv
ksv_fv_bursts.sv

[file files.f]
ksv_ntt_pkg.sv
ksv_ntt_bursts.sv
ksv_fv_bursts_check.sv
ksv_fv_bursts.sv
