rtl/ksv_pkg.sv
rtl/ksv_coef_pkg.sv
rtl/ksv_fifo.sv
rtl/ksv_ram_1rw.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_credit.sv
rtl/ksv_rr_arb.sv
rtl/ksv_reg_slice.sv
rtl/ksv_pick_first.sv
rtl/ksv_coef_lookup.sv
rtl/ksv_coef_fill.sv
rtl/ksv_coef.sv
rtl/ksv_gather_tags.sv
rtl/ksv_gather_lookup.sv
rtl/ksv_gather_dispatch.sv
rtl/ksv_gather_fill.sv
rtl/ksv_gather_issue.sv
rtl/ksv_gather_return.sv
rtl/ksv_gather.sv
dv/unit/ksv_coef/tb_coef_pkg.sv
dv/unit/ksv_coef/tb_coef_axi_mem.sv
dv/unit/coef_gather/tb_coef_gather.sv
-y rtl/macros
