# SYNTHESIS
# make synth BUILD=full|lite synthesizes the whole block (ksv_top_syn) and fails on negative
# setup slack. make synth UNIT=<unit> runs one unit, and make synth-units runs every unit
# and the glue one after the other and prints their table. Results land in
# build/syn/<unit>_<build>/.
BUILD         ?= full
SYN_CORES     ?= 2
SYN_UNITS     := ksv_regs ksv_struct ksv_coef ksv_gather ksv_small ksv_mont ksv_acc ksv_out ksv_glue
SYN_DIR        = $(CURDIR)/build/syn
SYN_FLOW       = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(1) BUILD=$(BUILD) \
                 WORK_HOME=$(SYN_DIR)/$(1)_$(BUILD) NUM_CORES=$(SYN_CORES)

# The flow's own step timer, for the timing step that the flow runs untimed
SYN_TIME       = /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.'

.PHONY: synth synth-unit synth-units synth-timing synth-summary synth-table

ifneq ($(filter synth%,$(MAKECMDGOALS)),)
  ifeq ($(filter $(BUILD),full lite ntt),)
    $(error BUILD must be full, lite or ntt, not $(BUILD))
  endif
endif

ifdef UNIT
synth: synth-unit
else
synth:
	@$(MAKE) --no-print-directory synth-unit UNIT=ksv_top_syn BUILD=$(BUILD)
	@$(MAKE) --no-print-directory synth-table BUILD=$(BUILD) SYN_UNITS=ksv_top_syn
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

# Timing and summary of a finished synthesis
synth-timing:
	@rm -f $(SYN_DIR)/$(UNIT)_$(BUILD)/summary.txt
	$(SYN_TIME) $(call SYN_FLOW,$(UNIT)) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing \
	  2>&1 | tee $(SYN_DIR)/$(UNIT)_$(BUILD)/timing.log
	@$(MAKE) --no-print-directory synth-summary UNIT=$(UNIT) BUILD=$(BUILD)

synth-summary:
	python3 syn/synth_summary.py unit $(SYN_DIR)/$(UNIT)_$(BUILD) $(UNIT) $(BUILD)

synth-table:
	python3 syn/synth_summary.py table $(SYN_DIR) $(BUILD) $(SYN_UNITS)
