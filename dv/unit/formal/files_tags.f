rtl/ksv_pkg.sv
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
formal/ksv_fv_gather_check.sv
formal/ksv_fv_tags.sv
dv/unit/formal/tb_ksv_fv_tags.sv
