rtl/ksv_pkg.sv
rtl/ksv_coef_pkg.sv
rtl/ksv_fifo.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_credit.sv
rtl/ksv_rr_arb.sv
rtl/ksv_reg_slice.sv
rtl/ksv_gather_tags.sv
rtl/ksv_gather_lookup.sv
rtl/ksv_gather_dispatch.sv
rtl/ksv_pick_first.sv
rtl/ksv_gather_fill.sv
rtl/ksv_gather_issue.sv
rtl/ksv_gather_return.sv
rtl/ksv_gather.sv
syn/layout/ksv_layout_pkg.sv
syn/layout/ksv_gather_pnr.sv
dv/unit/ksv_gather/ksv_gather_tb.sv
-y rtl/macros
