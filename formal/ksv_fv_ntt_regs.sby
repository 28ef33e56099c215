[tasks]
jobs
records
cover

[options]
jobs: mode prove
jobs: depth 3
records: mode prove
records: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
jobs: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_ntt_regs -G ProveRecords=0 -f files.f
records: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_ntt_regs -G ProveJobs=0 -f files.f
cover: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_ntt_regs -f files.f
prep -top ksv_fv_ntt_regs
memory_map
opt -fast

[files]
../rtl/ksv_pkg.sv
../rtl/ksv_ntt_pkg.sv
../rtl/ksv_ram_1r1w.sv
../rtl/ksv_fifo.sv
../rtl/ksv_ntt_regs.sv
ksv_fv_ntt_regs_check.sv
ksv_fv_ntt_regs.sv

[file files.f]
ksv_pkg.sv
ksv_ntt_pkg.sv
ksv_ram_1r1w.sv
ksv_fifo.sv
ksv_ntt_regs.sv
ksv_fv_ntt_regs_check.sv
ksv_fv_ntt_regs.sv
