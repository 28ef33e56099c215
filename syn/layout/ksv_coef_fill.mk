# The settings of the ksv_coef layout
include $(KSV_LAYOUT)/ksv_coef.mk
