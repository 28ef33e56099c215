rtl/ksv_lint.vlt
rtl/ksv_pkg.sv
rtl/ksv_struct_pkg.sv
rtl/ksv_fifo.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_reg_slice.sv
rtl/ksv_rr_arb.sv
rtl/ksv_axi_rd_mux.sv
rtl/ksv_struct_stream.sv
rtl/ksv_struct_fetch.sv
rtl/ksv_struct_land.sv
rtl/ksv_struct_open.sv
rtl/ksv_struct_rowq.sv
rtl/ksv_struct_emit.sv
rtl/ksv_struct.sv
dv/unit/ksv_struct/tb_ksv_struct.sv
-y rtl/macros
