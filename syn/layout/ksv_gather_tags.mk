# The settings of the ksv_gather layout
include $(KSV_LAYOUT)/ksv_gather.mk
