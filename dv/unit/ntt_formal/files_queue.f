rtl/ksv_lint.vlt
rtl/ksv_ram_1r1w.sv
rtl/ksv_fifo.sv
rtl/ksv_ntt_queue.sv
formal/ksv_fv_queue_check.sv
formal/ksv_fv_queue.sv
dv/unit/ntt_formal/tb_ksv_fv_queue.sv
