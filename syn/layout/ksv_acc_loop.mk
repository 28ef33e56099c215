# The lane banks are in this module, so it keeps the floorplan and hold margin of the unit
include $(KSV_LAYOUT)/ksv_acc.mk
