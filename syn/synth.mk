# SYNTHESIS
# make synth UNIT=<module> runs yosys and post-synthesis STA for one unit, or for the whole
# block through its flat-port wrapper by default. Results land in build/syn/<unit>/.
UNIT          ?= ksv_top_syn
SYN_CORES     ?= 2
SYN_WORK       = $(CURDIR)/build/syn/$(UNIT)
SYN_FLOW       = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) WORK_HOME=$(SYN_WORK) \
                 NUM_CORES=$(SYN_CORES)

.PHONY: synth synth-summary

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	TMPDIR=/tmp $(SYN_FLOW) synth-report 2>&1 | tee $(SYN_WORK)/flow.log
	@$(MAKE) --no-print-directory synth-summary UNIT=$(UNIT)

synth-summary:
	python3 syn/synth_summary.py $(SYN_WORK) $(UNIT)
