# Unit test of the bank state, timing, issue, refresh and command window units
ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD  ?= $(ROOT)/build/unit/issue
JOBS   ?= 2

SRCS := $(ROOT)/rtl/pkg/ilo_pkg.sv \
        $(ROOT)/rtl/ecc/ilo_gf_table_pkg.sv \
        $(ROOT)/rtl/ecc/ilo_gf_pkg.sv \
        $(ROOT)/rtl/prim/ilo_rr_arb.sv \
        $(ROOT)/rtl/prim/ilo_ram_1r1w.sv \
        $(ROOT)/rtl/sched/ilo_bank_state.sv \
        $(ROOT)/rtl/sched/ilo_timing.sv \
        $(ROOT)/rtl/sched/ilo_cmd_issue.sv \
        $(ROOT)/rtl/sched/ilo_refresh.sv \
        $(ROOT)/rtl/retry/ilo_retry_pkg.sv \
        $(ROOT)/rtl/retry/ilo_retry_search.sv \
        $(ROOT)/rtl/retry/ilo_retry_window.sv \
        $(ROOT)/rtl/retry/ilo_retry_events.sv \
        $(ROOT)/rtl/retry/ilo_retry.sv \
        $(ROOT)/rtl/ecc/ilo_rs_syndrome.sv \
        $(ROOT)/rtl/ecc/ilo_rs_correct.sv \
        $(ROOT)/rtl/ecc/ilo_rs_dec.sv \
        $(ROOT)/rtl/data/ilo_rd_return.sv \
        $(ROOT)/dv/unit/issue/issue_rule_checker.sv \
        $(ROOT)/dv/unit/issue/tb_issue.sv

VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          -I$(ROOT)/rtl/prim --top-module tb_issue $(COVERAGE)

# build:test:seed:postpone[:write-parity failures]
RUNS := large:random:1:8 large:random:2:2 large:random:3:1 large:allbank:1:8 \
        large:allbank:2:0 large:timing:1:8 large:timing:2:2 large:timing:3:1 \
        large:hot:1:8 large:hot:2:1 large:reset:1:8 \
        large:alert:1:8 large:alert_clear:1:8 large:alert_replay:1:8 large:alert_edge:1:8 \
        large:alert_ref:1:8 large:alert_ref:2:8 large:wpe:1:8:1 large:wpe:2:8:3 \
        large:wpe:3:8:4 large:fatal:1:8 large:recover:1:8 large:recover:2:2 \
        small:random:1:8 small:random:2:1 small:allbank:1:0 small:timing:1:8 \
        small:timing:2:2 small:hot:1:2 small:reset:1:1 small:alert:1:8 small:alert_clear:2:8 \
        small:alert_ref:1:8 small:alert_ref:2:4 small:wpe:1:8:3 small:fatal:1:8 \
        small:recover:1:4 small:recover:2:8 \
        large:alert_late:1:8 large:alert_late:2:8 small:alert_late:1:8 large:recover_late:1:8 \
        small:recover_late:2:4 large:replay_full:1:8 large:alert_refresh:1:8 \
        large:alert_wpe:1:8 large:alert_wpe:2:8 small:alert_wpe:1:8

# Runs that fail on the design as it stands: reported KNOWN, and FIXED once
# they pass (then take them off this list)
KNOWN :=

.PHONY: test build

test: build
	@fail=0; \
	for r in $(RUNS); do \
	  set -- $$(echo $$r | tr ':' ' '); \
	  log=$(BUILD)/$$1_$$2_$$3_$$4$${5:+_$$5}.log; \
	  timeout 600 $(BUILD)/$$1/tb_issue +TEST=$$2 +SEED=$$3 +POSTPONE=$$4 +FAILS=$${5:-1} \
	    +verilator+coverage+file+$${log%.log}.dat > $$log 2>&1; \
	  case " $(KNOWN) " in *" $$r "*) known=1;; *) known=0;; esac; \
	  if grep -q '^PASS' $$log; then \
	    if [ $$known = 1 ]; then echo "FIXED $$r"; else echo "PASS $$r"; fi; \
	  elif [ $$known = 1 ]; then echo "KNOWN $$r (see $$log)"; \
	  else echo "FAIL $$r (see $$log)"; fail=1; fi; \
	  grep '^PERF' $$log || true; \
	done; \
	exit $$fail

build: $(BUILD)/large/tb_issue $(BUILD)/small/tb_issue

$(BUILD)/large/tb_issue: $(SRCS)
	@mkdir -p $(BUILD)
	verilator $(VFLAGS) -GNUM_SID=4 -Mdir $(BUILD)/large -o tb_issue $(SRCS) > $(BUILD)/large.log 2>&1 || \
	  (cat $(BUILD)/large.log; exit 1)

$(BUILD)/small/tb_issue: $(SRCS)
	@mkdir -p $(BUILD)
	verilator $(VFLAGS) -GNUM_SID=1 -Mdir $(BUILD)/small -o tb_issue $(SRCS) > $(BUILD)/small.log 2>&1 || \
	  (cat $(BUILD)/small.log; exit 1)

# Runs with the check that unused command fields are zero, build:plusargs
EXTRA_RUNS := large:+TEST=allbank:+SEED=1:+POSTPONE=8:+FIELDS \
              small:+TEST=allbank:+SEED=2:+POSTPONE=0:+FIELDS \
              large:+TEST=random:+SEED=4:+POSTPONE=8:+FIELDS

.PHONY: extra

test: extra

extra: build
	@fail=0; \
	for r in $(EXTRA_RUNS); do \
	  set -- $$(echo $$r | tr ':' ' '); b=$$1; shift; \
	  log=$(BUILD)/extra_$$(echo $$r | tr ':+=' '___').log; \
	  timeout 600 $(BUILD)/$$b/tb_issue "$$@" +verilator+coverage+file+$${log%.log}.dat > $$log 2>&1; \
	  if grep -q '^PASS' $$log && ! grep -q '^%Error' $$log; then echo "PASS $$r"; \
	  else echo "FAIL $$r (see $$log)"; fail=1; fi; \
	done; \
	exit $$fail
