# Register block, error log, sequencer and scrubber unit tests: make -C dv/unit/regs [BUILD=dir]

REPO  ?= $(abspath ../../..)
BUILD ?= $(REPO)/build/unit/regs
JOBS  ?= 2

SOURCES := $(REPO)/rtl/pkg/ilo_pkg.sv $(REPO)/rtl/errlog/ilo_errlog.sv $(REPO)/rtl/regs/ilo_regs.sv \
           $(REPO)/rtl/seq/ilo_phy_seq.sv $(REPO)/dv/unit/regs/ilo_regs_tb.sv
SCRUB_SOURCES := $(REPO)/rtl/pkg/ilo_pkg.sv $(REPO)/rtl/scrub/ilo_scrub.sv \
                 $(REPO)/dv/unit/regs/ilo_scrub_tb.sv
VFLAGS  := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
           -I$(REPO)/rtl/prim -j $(JOBS) $(COVERAGE)

.PHONY: test clean

test: $(BUILD)/large/Vilo_regs_tb $(BUILD)/small/Vilo_regs_tb $(BUILD)/scrub/Vilo_scrub_tb
	@for b in large small; do \
	  $(BUILD)/$$b/Vilo_regs_tb +verilator+coverage+file+$(BUILD)/$$b/coverage.dat > $(BUILD)/$$b/run.log 2>&1; status=$$?; \
	  tail -n 3 $(BUILD)/$$b/run.log; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS ilo_regs_tb" $(BUILD)/$$b/run.log; then \
	    echo "regs unit test FAILED ($$b)"; exit 1; fi; \
	done
	@$(BUILD)/scrub/Vilo_scrub_tb +verilator+coverage+file+$(BUILD)/scrub/coverage.dat > $(BUILD)/scrub/run.log 2>&1; status=$$?; \
	  tail -n 3 $(BUILD)/scrub/run.log; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS ilo_scrub_tb" $(BUILD)/scrub/run.log; then \
	    echo "scrub unit test FAILED"; exit 1; fi

$(BUILD)/large/Vilo_regs_tb: $(SOURCES)
	@mkdir -p $(@D)
	verilator $(VFLAGS) --top-module ilo_regs_tb -Mdir $(@D) $(SOURCES) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(BUILD)/small/Vilo_regs_tb: $(SOURCES)
	@mkdir -p $(@D)
	verilator $(VFLAGS) --top-module ilo_regs_tb -DSMALL -Mdir $(@D) $(SOURCES) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(BUILD)/scrub/Vilo_scrub_tb: $(SCRUB_SOURCES)
	@mkdir -p $(@D)
	verilator $(VFLAGS) --top-module ilo_scrub_tb -Mdir $(@D) $(SCRUB_SOURCES) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

clean:
	rm -rf $(BUILD)
