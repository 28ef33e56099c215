[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top ksv_regs_record_fv ksv_pkg.sv ksv_regs_pkg.sv ksv_fifo.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv ksv_ram_1r1w.sv ksv_regs_perf.sv ksv_regs_seq.sv ksv_regs.sv ksv_regs_record_fv.sv
prep -top ksv_regs_record_fv

[files]
../../rtl/ksv_pkg.sv
../../rtl/ksv_regs_pkg.sv
../../rtl/ksv_fifo.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/ksv_ram_1r1w.sv
../../rtl/ksv_regs_perf.sv
../../rtl/ksv_regs_seq.sv
../../rtl/ksv_regs.sv
ksv_regs_record_fv.sv
