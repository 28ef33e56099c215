# MUTANTS
.PHONY: mutants

mutants:
	python3 dv/mutants/mutants.py run -j $(JOBS)
