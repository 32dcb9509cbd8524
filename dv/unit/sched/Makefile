# Scheduler unit test: make -C dv/unit/sched [BUILD_DIR=...]
ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/sched
JOBS      ?= 2

SRCS = $(ROOT)/rtl/pkg/ilo_pkg.sv \
       $(ROOT)/rtl/sched/ilo_sched_age.sv \
       $(ROOT)/rtl/sched/ilo_sched_pick_mux.sv \
       $(ROOT)/rtl/sched/ilo_sched_lowest.sv \
       $(ROOT)/rtl/sched/ilo_sched_bank_decode.sv \
       $(ROOT)/rtl/sched/ilo_sched_rdq.sv \
       $(ROOT)/rtl/sched/ilo_sched_wrq.sv \
       $(ROOT)/rtl/sched/ilo_sched_mode.sv \
       $(ROOT)/rtl/sched/ilo_hazard.sv \
       $(ROOT)/rtl/sched/ilo_sched.sv \
       ilo_sched_tb.sv

VFLAGS = --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
         -I$(ROOT)/rtl/prim --top-module ilo_sched_tb

LARGE = -GNUM_SID=4 -GRD_ENTRIES=96 -GWR_ENTRIES=48

# build:test:seed
DIRECTED = frfcfs age_order aged_miss aged_pair aged_pair_tras drain_mark drain_wait merge_fill merge_starve starve aged_write scrub_cancel \
           aged_turn_read aged_turn_drain drain_ref_lend turn_ref_lend drain_ref_both
RUNS     = $(foreach t,$(DIRECTED),small:$(t):1) \
           small:random:1 small:random:2 small:random:3 small:random:4 \
           large:random:1 large:drain_wait:1 large:starve:1 large:scrub_cancel:1 \
           large:aged_turn_read:1 large:aged_turn_drain:1 \
           large:drain_ref_lend:1 large:turn_ref_lend:1 large:drain_ref_both:1

.PHONY: test clean

$(BUILD_DIR)/small/Vilo_sched_tb: $(SRCS)
	mkdir -p $(BUILD_DIR)
	verilator $(VFLAGS) -Mdir $(BUILD_DIR)/small $(SRCS)

$(BUILD_DIR)/large/Vilo_sched_tb: $(SRCS)
	mkdir -p $(BUILD_DIR)
	verilator $(VFLAGS) $(LARGE) -Mdir $(BUILD_DIR)/large $(SRCS)

# Every run must print its PASS line and exit cleanly
test: $(BUILD_DIR)/small/Vilo_sched_tb $(BUILD_DIR)/large/Vilo_sched_tb
	@fail=0; for r in $(RUNS); do \
	  b=$${r%%:*}; rest=$${r#*:}; t=$${rest%%:*}; s=$${rest#*:}; \
	  log=$(BUILD_DIR)/$$b.$$t.$$s.log; \
	  $(BUILD_DIR)/$$b/Vilo_sched_tb +TEST=$$t +SEED=$$s > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$t " $$log; then echo "PASS $$b $$t $$s"; \
	  else echo "FAIL $$b $$t $$s (see $$log)"; fail=1; fi; \
	done; exit $$fail

clean:
	rm -rf $(BUILD_DIR)
