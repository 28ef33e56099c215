[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top ksv_ntt_cmp_pop_fv ksv_pkg.sv ksv_ntt_pkg.sv ksv_fifo.sv ksv_ntt_cmp_pop_fv.sv
prep -top ksv_ntt_cmp_pop_fv

[files]
../../rtl/ksv_pkg.sv
../../rtl/ksv_ntt_pkg.sv
../../rtl/ksv_fifo.sv
ksv_ntt_cmp_pop_fv.sv
