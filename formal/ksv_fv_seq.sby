[tasks]
barrier
cover

[options]
barrier: mode bmc
barrier: depth 28
cover: mode cover
cover: depth 28

[engines]
barrier: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_seq -f files.f
prep -top ksv_fv_seq
memory_map
opt -fast

[files]
../rtl/ksv_ntt_pkg.sv
../rtl/ksv_ntt_seq_order.sv
../rtl/ksv_ntt_seq_gen.sv
../rtl/ksv_ntt_seq.sv
ksv_fv_seq.sv

[file files.f]
ksv_ntt_pkg.sv
ksv_ntt_seq_order.sv
ksv_ntt_seq_gen.sv
ksv_ntt_seq.sv
ksv_fv_seq.sv
