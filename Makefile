# Kanazawa-SpMV build and check targets.

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
BUILDS      := full lite
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all ci lint lint-verilator lint-slang test elab regs regs-check model synth clean

all: lint test elab

ci: lint elab test

# LINT
lint: lint-verilator lint-slang regs-check

lint-verilator:
	@for build in $(BUILDS); do \
	  lite=$$([ $$build = lite ] && echo 1 || echo 0); \
	  echo "verilator lint: $$build"; \
	  verilator --lint-only -Wall --top-module ksv_top_syn -GLite=$$lite rtl/ksv_lint.vlt -f rtl/ksv_$$build.f; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  lite=$$([ $$build = lite ] && echo 1 || echo 0); \
	  echo "slang: $$build"; \
	  slang --top ksv_top_syn -G Lite=$$lite -f rtl/ksv_$$build.f --error-limit 20 -Werror -q; \
	done

# TESTS
test:
	python3 dv/run_tests.py -j $(JOBS)

# ELABORATION
elab:
	@mkdir -p build/elab
	@for build in $(BUILDS); do \
	  lite=$$([ $$build = lite ] && echo 1 || echo 0); \
	  echo "yosys elab: $$build"; \
	  yosys -q -l build/elab/$$build.log -p " \
	    read_slang --top ksv_top_syn -G Lite=$$lite -D SYNTHESIS -f rtl/ksv_$$build.f; \
	    hierarchy -check -top ksv_top_syn; \
	    proc; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    flatten; \
	    opt_clean; \
	    check -assert"; \
	done

# REGISTER TABLE
regs:
	python3 regs/gen_regs.py

regs-check:
	python3 regs/gen_regs.py --check

-include model/model.mk
-include syn/synth.mk
-include formal/formal.mk

clean:
	rm -rf build
