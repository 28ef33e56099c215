# Layout configuration: syn/config.mk with the reduced configuration of UNIT
KSV_LAYOUT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
include $(KSV_LAYOUT)/../config.mk

# REDUCED CONFIGURATION
# A unit with a layout wrapper (ksv_<unit>_pnr.sv) is laid out through it, with the
# configuration that the wrapper binds. Its own .mk file holds what else differs.
ifneq ($(wildcard $(KSV_LAYOUT)/$(UNIT)_pnr.sv),)
  KSV_FILES += $(KSV_LAYOUT)/ksv_layout_pkg.sv $(KSV_LAYOUT)/$(UNIT)_pnr.sv
  export DESIGN_NAME = $(UNIT)_pnr
  export VERILOG_TOP_PARAMS = Lite $(KSV_LITE)
endif
-include $(KSV_LAYOUT)/$(UNIT).mk
