# Four 16-bit digits keep the partial-product tree and the Barrett stages
export DESIGN_NAME        = ksv_small
export VERILOG_TOP_PARAMS = ElemWidth 64
