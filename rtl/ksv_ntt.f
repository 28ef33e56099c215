rtl/ksv_pkg.sv
rtl/ksv_ntt_pkg.sv
rtl/ksv_rst_sync.sv
rtl/ksv_fifo.sv
rtl/ksv_reg_slice.sv
rtl/ksv_ram_1rw.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_rr_arb.sv
rtl/ksv_credit.sv
rtl/ksv_modadd.sv
rtl/ksv_modsub.sv
rtl/ksv_mont_iter.sv
rtl/ksv_mont.sv
rtl/ksv_ntt_mul.sv
rtl/ksv_ntt_tile.sv
rtl/ksv_ntt_bfly.sv
rtl/ksv_ntt_twiddle_roots.sv
rtl/ksv_ntt_twiddle_stream.sv
rtl/ksv_ntt_twiddle_queue.sv
rtl/ksv_ntt_twiddle.sv
rtl/ksv_ntt_scale.sv
rtl/ksv_ntt_load_bursts.sv
rtl/ksv_ntt_load.sv
rtl/ksv_ntt_store_beats.sv
rtl/ksv_ntt_store.sv
rtl/ksv_ntt_seq_gen.sv
rtl/ksv_ntt_seq_order.sv
rtl/ksv_ntt_seq.sv
rtl/ksv_ntt_regs.sv
rtl/ksv_ntt_top.sv
rtl/ksv_ntt_top_syn.sv
-y rtl/macros
