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
~prove16: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_modsub -G Width=8 ksv_modsub.sv ksv_fv_modsub.sv
prove16: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_modsub -G Width=16 ksv_modsub.sv ksv_fv_modsub.sv
prep -top ksv_fv_modsub

[files]
../rtl/ksv_modsub.sv
ksv_fv_modsub.sv
