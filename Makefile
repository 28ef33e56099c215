# Kanazawa-SpMV build and check targets.

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
BUILDS      := full lite
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all ci lint lint-format lint-verilator lint-slang format test coverage elab elab-stops regs regs-check model synth gl clean

all: lint test elab

# Every check runs even after one fails, so that every figure is printed.
# formal and mutants share no files with test, so they run beside it, and
# their logs are printed once test is done. The summary gives each target's
# result and wall time.
CI_LOGS := build/ci

ci:
	@mkdir -p $(CI_LOGS)
	@: > $(CI_LOGS)/summary.txt
	@step() { \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$1 > $(CI_LOGS)/$$1.log 2>&1; then result=PASS; else result=FAIL; fi; \
	  printf 'ci %-9s %s %5d s\n' $$1 $$result $$(( $$(date +%s) - start )) >> $(CI_LOGS)/summary.txt; \
	}; \
	shown() { \
	  step $$1 & \
	  tail -n +1 -F --pid=$$! $(CI_LOGS)/$$1.log 2>/dev/null || true; \
	  wait $$!; \
	}; \
	for target in lint elab; do shown $$target; done; \
	step formal & formal=$$!; \
	step mutants & mutants=$$!; \
	shown test; \
	wait $$formal $$mutants; \
	shown coverage; \
	cat $(CI_LOGS)/formal.log $(CI_LOGS)/mutants.log; \
	cat $(CI_LOGS)/summary.txt; \
	! grep -q ' FAIL ' $(CI_LOGS)/summary.txt

# LINT
lint: lint-format lint-verilator lint-slang regs-check

# Verible style of rtl/, shared by the check and by make format
FORMAT_FLAGS := .verible-format
RTL_SOURCES  := $(wildcard rtl/*.sv rtl/macros/*.sv)

# A file passes only with exit status 0 and nothing on stderr. --verify exits 0
# on a syntax error or a missing file, so its status alone would pass them.
lint-format:
	@command -v verible-verilog-format >/dev/null || { echo "lint-format: verible-verilog-format not found"; exit 1; }
	@[ -f $(FORMAT_FLAGS) ] || { echo "lint-format: $(FORMAT_FLAGS) not found"; exit 1; }
	@[ -n "$(RTL_SOURCES)" ] || { echo "lint-format: no files in rtl/"; exit 1; }
	@echo "verible format: $(words $(RTL_SOURCES)) files"
	@failed=0; \
	for file in $(RTL_SOURCES); do \
	  if ! message=$$(verible-verilog-format --flagfile=$(FORMAT_FLAGS) --verify $$file 2>&1 >/dev/null) \
	     || [ -n "$$message" ]; then \
	    echo "$${message:-$$file: verible-verilog-format failed}"; \
	    failed=1; \
	  fi; \
	done; \
	[ $$failed -eq 0 ]

format:
	verible-verilog-format --flagfile=$(FORMAT_FLAGS) --inplace $(RTL_SOURCES)

lint-verilator:
	@for build in $(BUILDS); do \
	  lite=$$([ $$build = lite ] && echo 1 || echo 0); \
	  echo "verilator lint: $$build"; \
	  verilator --lint-only -Wall --top-module ksv_top_syn -GLite=$$lite rtl/ksv_lint.vlt -f rtl/ksv_$$build.f; \
	done
	@for test in 0 1; do \
	  echo "verilator lint: ntt, Test=$$test"; \
	  verilator --lint-only -Wall --top-module ksv_ntt_top_syn -GTest=$$test rtl/ksv_lint.vlt -f rtl/ksv_ntt.f; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  lite=$$([ $$build = lite ] && echo 1 || echo 0); \
	  echo "slang: $$build"; \
	  slang --top ksv_top_syn -G Lite=$$lite -f rtl/ksv_$$build.f --error-limit 20 -Werror -q; \
	done
	@for test in 0 1; do \
	  echo "slang: ntt, Test=$$test"; \
	  slang --top ksv_ntt_top_syn -G Test=$$test -f rtl/ksv_ntt.f --error-limit 20 -Werror -q; \
	done

# TESTS
# The test binaries carry line and cover-point coverage, so make test also
# leaves the data that make coverage reads.
test:
	python3 dv/run_tests.py -j $(JOBS)

# COVERAGE
coverage:
	python3 dv/cover/coverage.py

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
	@for test in 0 1; do \
	  echo "yosys elab: ntt, Test=$$test"; \
	  yosys -q -l build/elab/ntt_$$test.log -p " \
	    read_slang --top ksv_ntt_top_syn -G Test=$$test -D SYNTHESIS -f rtl/ksv_ntt.f; \
	    hierarchy -check -top ksv_ntt_top_syn; \
	    proc; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    flatten; \
	    opt_clean; \
	    check -assert"; \
	done
	@$(MAKE) --no-print-directory elab-stops

# Each size stop of rtl/ must fire at an illegal size and stay quiet at the
# nearest legal one.
elab-stops:
	python3 dv/elab/elab_stops.py

# REGISTER TABLE
regs:
	python3 regs/gen_regs.py

regs-check:
	python3 regs/gen_regs.py --check

-include model/model.mk
-include syn/synth.mk
-include syn/pnr.mk
-include formal/formal.mk
-include dv/mutants/mutants.mk
-include dv/gl/gl.mk

clean:
	rm -rf build
