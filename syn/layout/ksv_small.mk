# Three 16-bit digits and two 64-bit pieces keep every stage and the carry between pieces
export DESIGN_NAME        = ksv_small
export VERILOG_TOP_PARAMS = ElemWidth 48

# The digit products are dense in pins, so the core is made larger to ease detailed routing.
export CORE_UTILIZATION   = 30
