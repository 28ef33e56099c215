# The ksv_mont dispatcher of the ksv_gather layout, with the settings of that layout
include $(KSV_LAYOUT)/ksv_gather.mk

KSV_FILES += $(KSV_LAYOUT)/ksv_layout_pkg.sv $(KSV_LAYOUT)/ksv_gather_dispatch_pnr.sv
export DESIGN_NAME        = ksv_gather_dispatch_pnr
export VERILOG_TOP_PARAMS = Lite $(KSV_LITE) Mont 1
