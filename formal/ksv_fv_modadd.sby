[tasks]
prove8
prove16
cover

[options]
prove8: mode prove
prove16: mode prove
prove16: depth 6
cover: mode cover
cover: depth 6

[engines]
prove8: abc pdr
prove16: smtbmc yices
cover: smtbmc yices

[script]
~prove16: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_modadd -G Width=8 ksv_modadd.sv ksv_fv_modadd.sv
prove16: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_modadd -G Width=16 ksv_modadd.sv ksv_fv_modadd.sv
prep -top ksv_fv_modadd

[files]
../rtl/ksv_modadd.sv
ksv_fv_modadd.sv
