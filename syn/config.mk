# OpenROAD flow configuration shared by every unit. UNIT names the top module.
KSV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

UNIT ?= ksv_top_syn

# FILES
# Every unit is read from the file list of the whole block, so a unit that instantiates
# another one (ksv_acc and ksv_modadd, ksv_out and ksv_mont) finds it. The frontend
# elaborates only the tree under UNIT.
KSV_FILE_LIST ?= $(KSV_ROOT)/rtl/ksv_full.f

ifeq ($(wildcard $(KSV_FILE_LIST)),)
  $(error file list $(KSV_FILE_LIST) not found)
endif
KSV_FILES := $(addprefix $(KSV_ROOT)/,$(filter %.sv,$(shell cat $(KSV_FILE_LIST))))

# DESIGN
export PLATFORM           = asap7
export DESIGN_NAME        = $(UNIT)
export DESIGN_NICKNAME    = $(UNIT)
export VERILOG_FILES      = $(KSV_FILES)
export SDC_FILE           = $(KSV_ROOT)/syn/constraints.sdc

# Top-level parameter overrides as name value pairs, for example Lite 1
KSV_TOP_PARAMS ?=
ifneq ($(KSV_TOP_PARAMS),)
  export VERILOG_TOP_PARAMS = $(KSV_TOP_PARAMS)
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# CORNERS
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.60
