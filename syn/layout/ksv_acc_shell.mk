# The unit wrapper with its three largest modules as black boxes, so that the intakes, the
# arbiter, the product slice and the output buffer have a run of their own
include $(KSV_LAYOUT)/ksv_acc.mk
KSV_FILES += $(KSV_LAYOUT)/ksv_acc_pnr.sv
export DESIGN_NAME = ksv_acc_pnr
export SYNTH_BLACKBOXES = ksv_acc_loop ksv_acc_rows ksv_acc_lanes
