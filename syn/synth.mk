# SYNTHESIS
# make synth BUILD=full|lite synthesizes the whole SpMV engine (ksv_top_syn), and BUILD=ntt
# the NTT engine (ksv_ntt_top_syn). make synth UNIT=<unit> runs one unit, and make
# synth-units runs every unit of the build one after the other and prints their table.
# BUILD=ntt_test synthesizes the whole NTT engine at its test configuration, for the
# gate-level test. Results land in build/syn/<unit>_<build>/.
BUILD         ?= full
SYN_CORES     ?= 2
ifeq ($(BUILD),ntt_test)
  SYN_TOP     := ksv_ntt_top_syn
  SYN_UNITS   := ksv_ntt_top_syn
else ifeq ($(BUILD),ntt)
  SYN_TOP     := ksv_ntt_top_syn
  SYN_UNITS   := ksv_ntt_regs ksv_ntt_seq ksv_ntt_load ksv_ntt_store ksv_ntt_tile ksv_ntt_bfly \
                 ksv_ntt_twiddle ksv_ntt_scale
else
  SYN_TOP     := ksv_top_syn
  SYN_UNITS   := ksv_regs ksv_struct ksv_coef ksv_gather ksv_small ksv_mont ksv_acc ksv_out ksv_glue
endif
SYN_DIR        = $(CURDIR)/build/syn

# The test configuration runs the ntt flow with the wrapper's Test parameter set
ifeq ($(BUILD),ntt_test)
  SYN_BUILD    := ntt VERILOG_TOP_PARAMS='Test 1'
else
  SYN_BUILD    := $(BUILD)
endif
SYN_FLOW       = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(1) BUILD=$(SYN_BUILD) \
                 WORK_HOME=$(SYN_DIR)/$(1)_$(BUILD) NUM_CORES=$(SYN_CORES)

# The flow's own step timer, for the timing step that the flow runs untimed
SYN_TIME       = /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.'

.PHONY: synth synth-unit synth-units synth-timing synth-summary synth-table

ifneq ($(filter synth%,$(MAKECMDGOALS)),)
  ifeq ($(filter $(BUILD),full lite ntt ntt_test),)
    $(error BUILD must be full, lite, ntt or ntt_test, not $(BUILD))
  endif
  ifeq ($(BUILD),ntt_test)
    ifneq ($(filter-out ksv_ntt_top_syn,$(UNIT)),)
      $(error BUILD=ntt_test synthesizes the whole engine only, not UNIT=$(UNIT))
    endif
  endif
endif

ifdef UNIT
synth: synth-unit
else
synth:
	@$(MAKE) --no-print-directory synth-unit UNIT=$(SYN_TOP) BUILD=$(BUILD)
	@$(MAKE) --no-print-directory synth-table BUILD=$(BUILD) SYN_UNITS=$(SYN_TOP)
endif

synth-units:
	@for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit BUILD=$(BUILD) || true; \
	done
	@$(MAKE) --no-print-directory synth-table BUILD=$(BUILD)

synth-unit:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -x /usr/bin/time || { echo "synth: /usr/bin/time is missing"; exit 1; }
	@mkdir -p $(SYN_DIR)/$(UNIT)_$(BUILD)
	@rm -f $(SYN_DIR)/$(UNIT)_$(BUILD)/summary.txt
	TMPDIR=/tmp $(call SYN_FLOW,$(UNIT)) synth 2>&1 | tee $(SYN_DIR)/$(UNIT)_$(BUILD)/flow.log
	@$(MAKE) --no-print-directory synth-timing UNIT=$(UNIT) BUILD=$(BUILD)

# Timing and summary of a finished synthesis. The whole NTT engine is timed in OpenSTA
# alone on the hierarchical netlist, because OpenROAD's flat database of its 4.7 million
# cells took more than the machine's 21 GiB in the timing step. SYN_TIMING=openroad or
# sta overrides the choice.
ifeq ($(UNIT),ksv_ntt_top_syn)
  SYN_TIMING ?= sta
else
  SYN_TIMING ?= openroad
endif
SYN_RESULTS    = $(SYN_DIR)/$(UNIT)_$(BUILD)/results/asap7/$(UNIT)/base
SYN_REPORTS    = $(SYN_DIR)/$(UNIT)_$(BUILD)/reports/asap7/$(UNIT)/base
SYN_FLOW_VAR   = $$($(call SYN_FLOW,$(UNIT)) print-$(1) | sed -n 's/^$(1): //p')

synth-timing:
	@rm -f $(SYN_DIR)/$(UNIT)_$(BUILD)/summary.txt
ifeq ($(SYN_TIMING),sta)
	@test -f $(SYN_RESULTS)/1_2_yosys.v || { echo "synth-timing: no netlist in $(SYN_RESULTS)"; exit 1; }
	CORNER=$(call SYN_FLOW_VAR,CORNER) LIB_FILES="$(call SYN_FLOW_VAR,LIB_FILES)" \
	  DESIGN_NAME=$(call SYN_FLOW_VAR,DESIGN_NAME) KSV_NETLIST=$(SYN_RESULTS)/1_2_yosys.v \
	  KSV_SDC=$(SYN_RESULTS)/1_synth.sdc REPORTS_DIR=$(SYN_REPORTS) \
	  $(SYN_TIME) sta -no_init -exit $(CURDIR)/syn/timing_sta.tcl 2>&1 | tee $(SYN_DIR)/$(UNIT)_$(BUILD)/timing.log
else
	$(SYN_TIME) $(call SYN_FLOW,$(UNIT)) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing \
	  2>&1 | tee $(SYN_DIR)/$(UNIT)_$(BUILD)/timing.log
endif
	@$(MAKE) --no-print-directory synth-summary UNIT=$(UNIT) BUILD=$(BUILD)

synth-summary:
	python3 syn/synth_summary.py unit $(SYN_DIR)/$(UNIT)_$(BUILD) $(UNIT) $(BUILD)

synth-table:
	python3 syn/synth_summary.py table $(SYN_DIR) $(BUILD) $(SYN_UNITS)
