# OpenROAD flow configuration shared by every unit. UNIT names the run, BUILD the configuration.
KSV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

UNIT  ?= ksv_top_syn
BUILD ?= full

ifeq ($(filter $(BUILD),full lite ntt),)
  $(error BUILD must be full, lite or ntt, not $(BUILD))
endif
KSV_LITE := $(if $(filter lite,$(BUILD)),1,0)

# UNITS
# A unit of the block is synthesized through its wrapper in syn/wrappers/, which binds the
# configuration of the build. ksv_glue is the logic of ksv_top outside the units, through
# its own wrapper, because the slang frontend cannot blackbox a module with a type
# parameter. ksv_top_syn is the whole block flat. Any other module keeps its defaults.
KSV_UNITS := ksv_regs ksv_struct ksv_coef ksv_gather ksv_small ksv_mont ksv_acc ksv_out

# BUILD=ntt synthesizes the NTT engine, whole (ksv_ntt_top_syn) or one unit through its
# wrapper at the shipped configuration.
KSV_NTT_UNITS := ksv_ntt_regs ksv_ntt_seq ksv_ntt_load ksv_ntt_store ksv_ntt_tile ksv_ntt_bfly \
                 ksv_ntt_twiddle ksv_ntt_scale

# FILES
# The .sv lines of the build's file list only. The -y line naming the macro models is
# dropped, so synthesis takes the macros from their Liberty files.
KSV_FILE_LIST ?= $(KSV_ROOT)/rtl/ksv_$(BUILD).f

ifeq ($(wildcard $(KSV_FILE_LIST)),)
  $(error file list $(KSV_FILE_LIST) not found)
endif
KSV_FILES := $(addprefix $(KSV_ROOT)/,$(filter %.sv,$(shell cat $(KSV_FILE_LIST))))

ifeq ($(BUILD),ntt)
  ifneq ($(filter $(UNIT),$(KSV_NTT_UNITS)),)
    KSV_DESIGN := $(UNIT)_syn
    KSV_FILES  += $(KSV_ROOT)/syn/wrappers/$(UNIT)_syn.sv
  else
    KSV_DESIGN := $(UNIT)
  endif
else ifneq ($(filter $(UNIT),$(KSV_UNITS) ksv_glue),)
  KSV_DESIGN := $(UNIT)_syn
  KSV_FILES  += $(KSV_ROOT)/syn/wrappers/$(UNIT)_syn.sv
  export VERILOG_TOP_PARAMS = Lite $(KSV_LITE)
else ifeq ($(UNIT),ksv_top_syn)
  KSV_DESIGN := ksv_top_syn
  export VERILOG_TOP_PARAMS = Lite $(KSV_LITE)
else
  KSV_DESIGN := $(UNIT)
endif

# DESIGN
export PLATFORM           = asap7
export DESIGN_NAME        = $(KSV_DESIGN)
export DESIGN_NICKNAME    = $(UNIT)
export VERILOG_FILES      = $(KSV_FILES)
export SDC_FILE           = $(KSV_ROOT)/syn/constraints.sdc

# MACROS
# Every macro that the RAM wrappers use in either build
KSV_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_256x256

export ADDITIONAL_LEFS    = $(foreach m,$(KSV_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(KSV_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# SYNTHESIS
# SYNTH_MEMORY_MAX_BITS stays at the flow's default, so an array that the RAM wrappers
# leave in flops and that is too large fails synthesis.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# HIERARCHY
# Runs that hold ksv_mont keep their hierarchy, because ABC did not finish the flat
# 518,000-cell multiplier in over an hour. The frontend then reuses one module for
# every instance with the same parameters, so the sixteen ksv_mont_iter stages are
# mapped once. Other runs stay flat, and so do the layout runs (KSV_LAYOUT set), whose
# reduced multiplier is small. KSV_HIERARCHICAL=0 or 1 overrides the choice.
KSV_HIER_UNITS   := ksv_mont ksv_out ksv_top_syn ksv_ntt_top_syn ksv_ntt_bfly ksv_ntt_twiddle \
                    ksv_ntt_scale
KSV_HIERARCHICAL ?= $(if $(KSV_LAYOUT),0,$(if $(filter $(UNIT),$(KSV_HIER_UNITS)),1,0))
export SYNTH_HIERARCHICAL = $(KSV_HIERARCHICAL)
export SYNTH_SLANG_ARGS   = $(if $(filter 1,$(KSV_HIERARCHICAL)),--disable-instance-caching=false)

# MAPPING
# Runs that hold the 256-row ksv_acc map with the flow's area script. The speed
# script, five rounds of SOP balancing and resynthesis, did not finish the
# lane table of ksv_acc_lanes in over two hours, flat or with the hierarchy
# kept, while the area script maps the whole unit in about 75 minutes on a
# loaded machine. The area script does not balance long chains, so wide
# priority picks are written in log depth in the RTL (ksv_pick_first). Layout
# runs keep the speed script. KSV_ABC_AREA=0 or 1 overrides the choice.
KSV_AREA_UNITS := ksv_acc ksv_top_syn
KSV_ABC_AREA   ?= $(if $(KSV_LAYOUT),0,$(if $(filter $(UNIT),$(KSV_AREA_UNITS)),1,0))
export ABC_AREA = $(KSV_ABC_AREA)

# CORNERS
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.60
