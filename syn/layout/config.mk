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

# CLOCK TREE AND REPAIRS
# pre_cts.tcl lifts the reset exceptions of the SDC and raises the hold buffer cap, and
# repair_cap.tcl raises the cap again for the repair after global routing. A unit whose
# .mk file sets its own hook sources these from it.
export PRE_CTS_TCL          = $(KSV_LAYOUT)/pre_cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(KSV_LAYOUT)/repair_cap.tcl

# With no delay outside the ports, every flop that takes an input directly ends the hold
# repair at about the margin, and the router's detours can take such paths below zero.
# Repair to 10 ps unless the unit's .mk file sets its own margin.
export HOLD_SLACK_MARGIN = 10

-include $(KSV_LAYOUT)/$(UNIT).mk
