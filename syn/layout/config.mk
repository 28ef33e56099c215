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

# CLOCK TREE
# pre_cts.tcl lifts the reset exceptions of the SDC and raises the hold buffer cap. A
# unit whose .mk file sets its own PRE_CTS_TCL sources pre_cts.tcl from it.
export PRE_CTS_TCL = $(KSV_LAYOUT)/pre_cts.tcl

-include $(KSV_LAYOUT)/$(UNIT).mk
