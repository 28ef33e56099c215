# Four 16-bit digits and one 64-bit piece keep every stage of the full multiplier
export DESIGN_NAME        = ksv_mont
export VERILOG_TOP_PARAMS = ElemWidth 64
