rtl/ksv_pkg.sv
${KSV_GL_NETLIST}
${KSV_GL_CELLS}
${FLOW_HOME}/platforms/asap7/verilog/stdcell/empty.v
+libext+.sv
-y rtl/macros
dv/gl/ksv_gl_top.sv
dv/tb/ksv_reg_defs_pkg.sv
dv/tb/ksv_reg_sweep.sv
dv/tb/ksv_tb_pkg.sv
dv/tb/ksv_tb_apb_if.sv
dv/tb/ksv_tb_apb_host.sv
dv/tb/ksv_tb_axi_mem.sv
dv/tb/ksv_tb_axis_sink.sv
dv/top/ksv_tb_top.sv
