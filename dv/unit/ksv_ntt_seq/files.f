rtl/ksv_ntt_pkg.sv
rtl/ksv_ntt_seq_order.sv
rtl/ksv_ntt_seq_gen.sv
rtl/ksv_ntt_seq.sv
dv/unit/ksv_ntt_seq/tb_ksv_ntt_seq.sv
