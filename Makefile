# Iloilo-HBMC build and check targets

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
export TMPDIR := /tmp

RTL_F      := rtl/ilo_hbmc.f
VLT_WAIVE  := rtl/lint/verilator.vlt

LARGE_G    := -GNUM_PC=2 -GNUM_SID=4 -GRD_ENTRIES=96 -GWR_ENTRIES=48 -GROB_SLOTS=128 -GADDR_W=31
SMALL_G    := -GNUM_PC=1 -GNUM_SID=1 -GRD_ENTRIES=32 -GWR_ENTRIES=16 -GROB_SLOTS=32 -GADDR_W=29

.PHONY: all lint lint-verilator lint-slang elab test unit-test model clean

all: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module ilo_hbmc $(VLT_WAIVE) -f $(RTL_F) $(LARGE_G)
	verilator --lint-only -Wall --top-module ilo_hbmc $(VLT_WAIVE) -f $(RTL_F) $(SMALL_G)
	@echo "lint-verilator: large and small builds clean"

# Unused signals are left to Verilator's UNUSEDSIGNAL, whose waivers sit at
# each signal with their reason, so slang's copy of that check is off
SLANG_W    := -Weverything -Werror -Wno-unused-but-set-variable

lint-slang:
	slang --top ilo_hbmc -f $(RTL_F) $(LARGE_G) $(SLANG_W) --quiet
	slang --top ilo_hbmc -f $(RTL_F) $(SMALL_G) $(SLANG_W) --quiet
	@echo "lint-slang: large and small builds clean"

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/large.log -p 'read_slang -f $(RTL_F) --top ilo_hbmc $(LARGE_G) -DSYNTHESIS --unroll-limit=1000000; tcl syn/elab.tcl'
	yosys -q -l $(BUILD)/elab/small.log -p 'read_slang -f $(RTL_F) --top ilo_hbmc $(SMALL_G) -DSYNTHESIS --unroll-limit=1000000; tcl syn/elab.tcl'
	@echo "elab: large and small builds have no latch, loop, undriven or multiply driven net"

# Murphi models, one at a time on two threads. A model that runs past
# MODEL_LIMIT seconds fails like one that reports an error.
MODEL_LIMIT ?= 300

model:
	@mkdir -p $(BUILD)/model
	@fail=0; \
	for m in model/*.m; do \
	  n=$$(basename $$m .m); \
	  echo "== $$n"; \
	  if ! rumur --threads 2 $$m --output $(BUILD)/model/$$n.c || \
	     ! cc -O2 -mcx16 -o $(BUILD)/model/$$n $(BUILD)/model/$$n.c -lpthread; then \
	    echo "$$n: does not build"; fail=1; continue; \
	  fi; \
	  start=$$(date +%s); \
	  timeout $(MODEL_LIMIT) $(BUILD)/model/$$n > $(BUILD)/model/$$n.log 2>&1; \
	  rc=$$?; \
	  wall=$$(( $$(date +%s) - start )); \
	  grep -E 'cover "|states, ' $(BUILD)/model/$$n.log | grep -v explored; \
	  grep -A2 'error trace for' $(BUILD)/model/$$n.log | tail -1; \
	  if [ $$rc -eq 124 ]; then \
	    echo "$$n: FAIL, stopped at the $(MODEL_LIMIT) s limit"; fail=1; \
	  elif [ $$rc -ne 0 ]; then \
	    echo "$$n: FAIL after $$wall s, trace in $(BUILD)/model/$$n.log"; fail=1; \
	  else \
	    echo "$$n: pass, $$wall s wall"; \
	  fi; \
	done; \
	exit $$fail

# Unit testbenches, each with its own make file
UNIT_BUILD := $(abspath $(BUILD))/unit

UNIT_TESTS := unit-fe unit-sched unit-issue unit-ecc unit-regs unit-stack unit-seq

.PHONY: $(UNIT_TESTS)

unit-test: $(UNIT_TESTS)

unit-fe:
	$(MAKE) -C dv/unit/fe test BUILD_DIR=$(UNIT_BUILD)/fe
unit-sched:
	$(MAKE) -C dv/unit/sched test BUILD_DIR=$(UNIT_BUILD)/sched
unit-issue:
	$(MAKE) -C dv/unit/issue test BUILD=$(UNIT_BUILD)/issue
unit-ecc:
	$(MAKE) -C dv/unit/ecc run BUILD=$(UNIT_BUILD)/ecc
unit-regs:
	$(MAKE) -C dv/unit/regs test BUILD=$(UNIT_BUILD)/regs
unit-stack:
	$(MAKE) -C dv/unit/stack test BUILD=$(UNIT_BUILD)/stack
unit-seq:
	$(MAKE) -C dv/unit/seq test BUILD=$(UNIT_BUILD)/seq

# The top-level builds take longest, so they go ahead of the unit tests
include dv/tests.mk
include dv/coverage/coverage.mk
include dv/ram_macro.mk

test: unit-test
include dv/mutants/mutants.mk
include syn/synth.mk
include syn/pnr.mk
include syn/netlist.mk
include dv/formal/formal.mk

clean:
	rm -rf $(BUILD)
