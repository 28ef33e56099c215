-f rtl/ksv_ntt.f
dv/tb/ksv_reg_defs_pkg.sv
dv/tb/ksv_ntt_reg_defs_pkg.sv
dv/tb/ksv_ntt_reg_sweep.sv
dv/tb/ksv_tb_pkg.sv
dv/tb/ksv_tb_apb_if.sv
dv/tb/ksv_tb_apb_host.sv
dv/ntt/ksv_ntt_model.sv
dv/ntt/ksv_ntt_tb_pkg.sv
dv/tb/ksv_tb_ntt_mem.sv
dv/ntt/ksv_ntt_tb_top.sv
-f formal/ksv_fv_ntt.f
