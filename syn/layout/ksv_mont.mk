# Two 16-bit digits keep the iteration fed by the entry, one fed by another iteration, and
# the final subtraction in one 64-bit piece as at 64 bits
export DESIGN_NAME        = ksv_mont
export VERILOG_TOP_PARAMS = ElemWidth 32
