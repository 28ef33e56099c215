# MUTANTS
# make mutants ENGINE=spmv or ENGINE=ntt runs one engine's table
.PHONY: mutants

ENGINE ?= all

mutants:
	python3 dv/mutants/mutants.py run --engine $(ENGINE) -j $(JOBS)
