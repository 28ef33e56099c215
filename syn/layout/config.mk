# Layout configuration: syn/config.mk with the reduced configuration of UNIT
KSV_LAYOUT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
include $(KSV_LAYOUT)/../config.mk

# REDUCED CONFIGURATION
# A unit with a layout wrapper (ksv_<unit>_pnr.sv) is laid out through it, with the
# configuration that the wrapper binds. Its own .mk file holds what else differs. A
# module of a unit is laid out the same way, through a wrapper that binds the parameters
# that the module gets in the unit's layout. The wrappers take the reduced configurations
# from ksv_layout_pkg.
ifneq ($(wildcard $(KSV_LAYOUT)/$(UNIT)_pnr.sv),)
  KSV_FILES += $(KSV_LAYOUT)/ksv_layout_pkg.sv $(KSV_LAYOUT)/$(UNIT)_pnr.sv
  export DESIGN_NAME = $(UNIT)_pnr
  export VERILOG_TOP_PARAMS = Lite $(KSV_LITE)
endif
-include $(KSV_LAYOUT)/$(UNIT).mk
