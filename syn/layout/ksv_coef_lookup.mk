# The settings of the ksv_coef layout, whose data RAM tiles this module holds
include $(KSV_LAYOUT)/ksv_coef.mk
