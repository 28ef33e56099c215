rtl/ksv_pkg.sv
dv/tb/ksv_tb_pkg.sv
dv/tb/ksv_tb_axi_mem.sv
dv/top/ksv_tb_selftest.sv
