# Mutation run over dv/mutants/mutants.tsv, included by the Makefile

MUTANTS_JOBS ?= 3

.PHONY: mutants

mutants:
	python3 dv/mutants/run.py -j $(MUTANTS_JOBS) --work $(abspath $(BUILD))/mutants
