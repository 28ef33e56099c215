# LAYOUT
# make pnr UNIT=<unit> lays out one unit in build/pnr/<unit>/ and checks it, and make pnr
# lays out every unit and the glue one after the other and prints their table.
PNR_CORES  ?= 2
PNR_UNITS  := ksv_glue ksv_regs ksv_small ksv_mont ksv_struct ksv_coef ksv_gather ksv_acc \
              ksv_out
PNR_DIR     = $(CURDIR)/build/pnr
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/layout/config.mk UNIT=$(1) BUILD=full \
              WORK_HOME=$(PNR_DIR)/$(1) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-unit pnr-resume pnr-corners pnr-check

ifdef UNIT
pnr: pnr-unit
else
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || true; \
	done
	python3 syn/pnr_check.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS))
endif

pnr-unit:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)/$(UNIT)
	@mkdir -p $(PNR_DIR)/$(UNIT)
	TMPDIR=/tmp $(call PNR_FLOW,$(UNIT)) 2>&1 | tee $(PNR_DIR)/$(UNIT)/flow.log
	@$(MAKE) --no-print-directory pnr-corners pnr-check UNIT=$(UNIT)

# A run that was stopped, for example by the kernel when memory ran out, continues from its
# last finished step.
pnr-resume:
	@test -d $(PNR_DIR)/$(UNIT)/results || { echo "pnr-resume: no run in $(PNR_DIR)/$(UNIT)"; exit 1; }
	TMPDIR=/tmp $(call PNR_FLOW,$(UNIT)) 2>&1 | tee -a $(PNR_DIR)/$(UNIT)/flow.log
	@$(MAKE) --no-print-directory pnr-corners pnr-check UNIT=$(UNIT)

# The reset tree exists on the final database, so the per-corner run times the reset pins.
pnr-corners:
	KSV_TIME_RESET=1 $(call PNR_FLOW,$(UNIT)) run RUN_SCRIPT=$(CURDIR)/syn/layout/corners.tcl \
	  RUN_LOG_NAME_STEM=6_corners

pnr-check:
	python3 syn/pnr_check.py $(PNR_DIR)/$(UNIT)

# NTT UNITS
# The small units of the NTT engine are laid out whole at the shipped configuration, through
# their synthesis wrappers. The later BUILD on the flow's command line wins.
PNR_NTT_UNITS := ksv_ntt_seq ksv_ntt_load ksv_ntt_store ksv_ntt_regs
PNR_UNITS     += $(PNR_NTT_UNITS)

ifneq ($(filter $(UNIT),$(PNR_NTT_UNITS)),)
  PNR_FLOW += BUILD=ntt
endif
