# Mutation run over dv/mutants/mutants.tsv, included by the Makefile

MUTANTS_JOBS  ?= 2
MUTANTS_UNITS ?= fe,sched,issue,ecc,regs,seq
MUTANTS_WORK  := $(abspath $(BUILD))/mutants

.PHONY: mutants mutants-all mutants-eqy

# Every row against the run that killed it, or its equivalence proof
mutants:
	python3 dv/mutants/run.py -j $(MUTANTS_JOBS) --units $(MUTANTS_UNITS) --work $(MUTANTS_WORK)

# Every row against every run of its unit, and the quickest run that kills
# it written into the table
mutants-all:
	python3 dv/mutants/run.py -j $(MUTANTS_JOBS) --units $(MUTANTS_UNITS) --all-runs --record \
	  --work $(MUTANTS_WORK)

mutants-eqy:
	python3 dv/mutants/prove.py -j $(MUTANTS_JOBS) --control --work $(MUTANTS_WORK)/eqy
