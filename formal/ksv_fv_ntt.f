formal/ksv_fv_bursts_check.sv
formal/ksv_fv_queue_check.sv
formal/ksv_fv_ntt_regs_check.sv
formal/ksv_fv_ntt_bind.sv
