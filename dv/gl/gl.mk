# GATE-LEVEL TEST
# make gl BUILD=full|lite runs the reset test from X and one generated case in Icarus on the
# ksv_top_syn netlist of make synth, or on NETLIST=<file>. The top-level test in Verilator ran
# out of memory on the 24 GB machine, so it runs only with GL_ARGS=--verilator.
# make gl BUILD=ntt_test runs the same two checks on the ksv_ntt_top_syn netlist of
# make synth BUILD=ntt_test, the NTT engine at its test configuration.
BUILD       ?= full
GL_TOP      := $(if $(filter ntt_test,$(BUILD)),ksv_ntt_top_syn,ksv_top_syn)
NETLIST     ?= build/syn/$(GL_TOP)_$(BUILD)/results/asap7/$(GL_TOP)/base/1_2_yosys.v
GL_JOBS     ?= 2
GL_ARGS     ?=

.PHONY: gl

gl:
	python3 dv/gl/run_gl.py --build $(BUILD) --netlist $(NETLIST) -j $(GL_JOBS) $(GL_ARGS)
