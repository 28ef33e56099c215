rtl/ksv_pkg.sv
rtl/ksv_coef_pkg.sv
rtl/ksv_regs_pkg.sv
rtl/ksv_struct_pkg.sv
rtl/ksv_rst_sync.sv
rtl/ksv_fifo.sv
rtl/ksv_reg_slice.sv
rtl/ksv_ram_1rw.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_credit.sv
rtl/ksv_rr_arb.sv
rtl/ksv_acc.sv
rtl/ksv_acc_intake.sv
rtl/ksv_acc_lanes.sv
rtl/ksv_acc_loop.sv
rtl/ksv_acc_rows.sv
rtl/ksv_axi_rd_mux.sv
rtl/ksv_coef.sv
rtl/ksv_coef_fill.sv
rtl/ksv_coef_lookup.sv
rtl/ksv_gather.sv
rtl/ksv_gather_dispatch.sv
rtl/ksv_pick_first.sv
rtl/ksv_gather_fill.sv
rtl/ksv_gather_issue.sv
rtl/ksv_gather_lookup.sv
rtl/ksv_gather_return.sv
rtl/ksv_gather_tags.sv
rtl/ksv_modadd.sv
rtl/ksv_mont.sv
rtl/ksv_mont_iter.sv
rtl/ksv_out.sv
rtl/ksv_out_check.sv
rtl/ksv_out_stream.sv
rtl/ksv_regs.sv
rtl/ksv_regs_perf.sv
rtl/ksv_regs_seq.sv
rtl/ksv_small.sv
rtl/ksv_small_mul.sv
rtl/ksv_struct.sv
rtl/ksv_struct_emit.sv
rtl/ksv_struct_fetch.sv
rtl/ksv_struct_land.sv
rtl/ksv_struct_open.sv
rtl/ksv_struct_rowq.sv
rtl/ksv_struct_stream.sv
rtl/ksv_top.sv
rtl/ksv_top_syn.sv
-y rtl/macros
