KSV_FILES += $(KSV_LAYOUT)/ksv_acc_layout_pkg.sv
