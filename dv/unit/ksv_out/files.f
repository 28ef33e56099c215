rtl/ksv_pkg.sv
rtl/ksv_ram_1r1w.sv
rtl/ksv_reg_slice.sv
rtl/ksv_mont_iter.sv
rtl/ksv_mont.sv
rtl/ksv_out_stream.sv
rtl/ksv_out_check.sv
rtl/ksv_out.sv
dv/unit/ksv_out/tb_ksv_out.sv
-y rtl/macros
