# Sequencer unit test: make -C dv/unit/seq [BUILD=dir]

REPO  ?= $(abspath ../../..)
BUILD ?= $(REPO)/build/unit/seq
JOBS  ?= 2

SOURCES := $(REPO)/rtl/pkg/ilo_pkg.sv $(REPO)/rtl/seq/ilo_phy_seq.sv \
           $(REPO)/dv/unit/seq/ilo_phy_seq_tb.sv
VFLAGS  := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
           -I$(REPO)/rtl/prim --top-module ilo_phy_seq_tb -j $(JOBS) $(COVERAGE)

.PHONY: test clean

test: $(BUILD)/large/Vilo_phy_seq_tb $(BUILD)/small/Vilo_phy_seq_tb
	@for b in large small; do \
	  $(BUILD)/$$b/Vilo_phy_seq_tb +verilator+seed+1 +verilator+coverage+file+$(BUILD)/$$b/coverage.dat \
	    > $(BUILD)/$$b/run.log 2>&1; status=$$?; \
	  tail -n 3 $(BUILD)/$$b/run.log; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS ilo_phy_seq_tb" $(BUILD)/$$b/run.log || \
	     grep -q "%Error" $(BUILD)/$$b/run.log; then \
	    echo "sequencer unit test FAILED ($$b)"; exit 1; fi; \
	done

$(BUILD)/large/Vilo_phy_seq_tb: $(SOURCES)
	@mkdir -p $(@D)
	verilator $(VFLAGS) -Mdir $(@D) $(SOURCES) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(BUILD)/small/Vilo_phy_seq_tb: $(SOURCES)
	@mkdir -p $(@D)
	verilator $(VFLAGS) -DSMALL -Mdir $(@D) $(SOURCES) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

clean:
	rm -rf $(BUILD)
