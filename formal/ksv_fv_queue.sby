[tasks]
prove
prove2
cover

[options]
prove: mode prove
prove: depth 4
prove2: mode prove
prove2: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
~prove2: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_queue -f files.f
prove2: read_slang -D SYNTHESIS -D FORMAL --top ksv_fv_queue -G Depth=2 -f files.f
prep -top ksv_fv_queue
memory_map
opt -fast

[files]
../rtl/ksv_ram_1r1w.sv
../rtl/ksv_fifo.sv
../rtl/ksv_ntt_queue.sv
ksv_fv_queue_check.sv
ksv_fv_queue.sv

[file files.f]
ksv_ram_1r1w.sv
ksv_fifo.sv
ksv_ntt_queue.sv
ksv_fv_queue_check.sv
ksv_fv_queue.sv
