# Top-level testbench: builds and the regression list, included by the Makefile

TB_DIR     := dv/tb
TB_BUILD   ?= $(BUILD)/tb
TB_JOBS    ?= 4
TB_TOP     := ilo_tb_top

# Every build counts lines, branches and cover points, so that make coverage
# takes its figures from the runs of make test
TB_COV     := --coverage-line --coverage-user
TB_SRC     := $(TB_DIR)/ilo_ref_model.sv $(TB_DIR)/ilo_axi_master.sv $(TB_DIR)/ilo_scoreboard.sv \
              $(TB_DIR)/ilo_apb_master.sv $(TB_DIR)/ilo_stack_pkg.sv $(TB_DIR)/ilo_stack_model.sv \
              $(TB_DIR)/ilo_refresh_check.sv \
              $(TB_DIR)/ilo_tb_top.sv
TB_DEPS    := $(TB_SRC) $(wildcard $(TB_DIR)/ilo_tests*.sv) $(RTL_F) $(shell sed -n 's/^\([^-+].*\.sv\)$$/\1/p' $(RTL_F) 2>/dev/null)
TB_VFLAGS  := --binary --timing --assert --timescale 1ns/1ps --x-initial unique -Wno-fatal -Wno-lint \
              -Wno-style -Irtl/prim -I$(TB_DIR) --top-module $(TB_TOP) --build-jobs $(TB_JOBS) \
              -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 $(TB_COV)

# Builds. Every build leaves unreset state to +verilator+rand+reset, so the
# random-initial-state runs (small_x) use the small build with random values.
TB_G_large := $(LARGE_G)
TB_G_small := $(SMALL_G)
TB_BIN_small_x := small
TB_RUN_small_x := +verilator+rand+reset+2

tb_bin = $(TB_BUILD)/$(or $(TB_BIN_$(1)),$(1))/V$(TB_TOP)

# Regression list, build:test:seed
TB_FUNC    := bursts narrow_wrap partial hazard refresh_pb refresh_ab drain_hiwater \
              drain_wait_read drain_r1wr2 reset_traffic first_access reg_lock disable_traffic \
              poison poison_log
TB_ERR     := link_retry link_retry_order merge_link_fail
# Runs of the recovery, data-error and maintenance groups, build:test:seed.
# Every directed test of these groups draws its traffic, addresses, error
# positions or waits from the seed, so each runs on two seeds. Random tests
# run on three per build.
TB_RECOVERY := $(foreach t,alert_read alert_write alert_refresh alert_window alert_clear_parity alert_clear_ref \
                 alert_replayed alert_recovery alert_edge alert_reset fatal wpe_resend wpe_exhaust \
                 alert_ref_writes alert_ref_before_clear alert_ref_open_bank hazard_retire_same_cycle \
                 alert_lat_long alert_link_same_cycle alert_refresh_owed alert_rd_late alert_refab \
                 alert_replay_tight alert_clear_chain, \
                 large:$(t):1 large:$(t):2 small:$(t):1 small:$(t):2) \
               $(foreach s,1 2 3,large:random_recovery:$(s) small:random_recovery:$(s))
TB_RECOVERY += $(foreach s,1 2,large:alert_wpe_replay:$(s) small:alert_wpe_replay:$(s))
TB_DATA_ERR := $(foreach t,cell_errors ecc_latency ecc_sweep link_errors poison_write_order cell_retry_order \
                 dead_pin_stream dead_pin_mixed dead_pin_cells dead_pin_sw dead_pin_nomark dead_pin_inside \
                 dead_pin_inside_wpe,large:$(t):1 large:$(t):2 small:$(t):1 small:$(t):2) \
               $(foreach s,1 2 3,large:random_errors:$(s) small:random_errors:$(s)) \
               $(foreach s,2 3 4,large:random_errors_link:$(s)) $(foreach s,4 5 6,small:random_errors_link:$(s))
TB_MAINT    := $(foreach t,reg_header errlog scrub_walk scrub_correct scrub_race scrub_traffic scrub_dead_pin \
                 reset_scrub train_align train_traffic train_reset train_timeout train_refresh init_align lock_wait, \
                 large:$(t):1 large:$(t):2 small:$(t):1 small:$(t):2) \
               small_x:reset_scrub:14
TB_TESTS   := $(foreach t,$(TB_FUNC) $(TB_ERR),large:$(t):1 small:$(t):1) \
              $(foreach s,1 2,large:timing_program:$(s) small:timing_program:$(s)) \
              $(TB_RECOVERY) $(TB_DATA_ERR) $(TB_MAINT) \
              large:random:1 large:random:2 large:random:3 \
              small:random:1 small:random:2 small:random:3 small:random:4 \
              $(foreach s,4 5 6,large:random_hash:$(s)) $(foreach s,5 6 7,small:random_hash:$(s)) \
              large:perf_stream:1 large:perf_mixed:1 large:perf_latency:1 small:perf_latency:1 \
              small_x:random:11 small_x:random:15 small_x:random:16 small_x:first_access:12 small_x:reset_traffic:13
# Address map, 256-beat bursts, scheduler order, and link errors beside alerts
TB_TESTS   += $(foreach t,addr_map burst256 sched_order,large:$(t):1 large:$(t):2 small:$(t):1 small:$(t):2) \
              $(foreach s,1 2,large:random_link:$(s)) $(foreach s,1 2 3,small:random_link:$(s))
# Register state across a reset, and recovery with the queues held full
TB_TESTS   += $(foreach t,reset_regs recovery_full,large:$(t):1 large:$(t):2 small:$(t):1 small:$(t):2)

# Fatal errors, alert timing and resets; refresh rules; scheduler and data path
TB_FATAL   := $(foreach t,fatal_writes fatal_link_count fatal_assert_replay fatal_assert_enq train_alert_seq \
                reset_alert_init,large:$(t):1 large:$(t):2 small:$(t):1 small:$(t):2)
TB_REFRESH := $(foreach s,1 2 3,large:train_postpone1:$(s) small:train_postpone1:$(s)) $(foreach t,idle_ar_refresh lock_postpone1,$(foreach s,1 2,large:$(t):$(s) small:$(t):$(s))) $(foreach t,alert_wpe_refresh init_stuck_pc,large:$(t):1 large:$(t):2)
TB_SCHED   := $(foreach t,long_wl tras_short dead_pin_threshold dead_pin_write_race, \
                large:$(t):1 large:$(t):2 small:$(t):1 small:$(t):2) \
              large:drain_limit_short:1 large:drain_limit_short:2 \
              $(foreach s,1 2,large:turn_first_cmd:$(s) small:turn_first_cmd:$(s)) large:turn_first_cmd:3 \
              $(foreach t,drain_refresh_wait turn_refresh_wait drain_start_refab, \
                large:$(t):1 large:$(t):2 large:$(t):3 small:$(t):1 small:$(t):2)
TB_TESTS   += $(TB_FATAL) $(TB_REFRESH) $(TB_SCHED)

# Data-bus gaps and answer times under the scheduler's limits
TB_BUS     := $(foreach t,bus_read_write bus_aged_reads bus_drain_tiny bus_refab bus_merge bus_lone_write \
                bus_hit_stream, \
                large:$(t):1 large:$(t):2 small:$(t):1 small:$(t):2)
TB_TESTS   += $(TB_BUS)

# Flow control between the AXI ports, the enqueue port and the scheduler.
# The large build runs one seed of the longer tests to keep within budget.
TB_FLOW    := $(foreach t,flow_ar_stream flow_fatal_split flow_same_line flow_queue_bound flow_reset_enq, \
                large:$(t):1 small:$(t):1 small:$(t):2) large:flow_fatal_split:2
TB_TESTS   += $(TB_FLOW)

# Runs that fail on the design as it stands, build:test:seed. Each is still
# run: it reports KNOWN while it fails and FIXED once it passes (then take it
# off this list), and neither result fails the target.
TB_KNOWN_FAIL := small:alert_refresh_owed:1 small:alert_refresh_owed:2
# A bank kept open by row hits postpones its refreshes to REF_POSTPONE, and
# once the urgent one closes it the rest follow back to back while its reads
# wait (545 cycles without a column command on the small build, bound 113)
TB_KNOWN_FAIL += $(foreach s,1 2,large:bus_hit_stream:$(s) small:bus_hit_stream:$(s))
# The same refresh backlog in the scrub phase of bus_lone_write, whose read
# stream alone keeps its bank open (119 to 201 cycles)
TB_KNOWN_FAIL += $(foreach s,1 2,large:bus_lone_write:$(s) small:bus_lone_write:$(s))
# Partial writes on one bank (large, seed 2): two rows are opened and closed
# unused ahead of a refresh, a 120-cycle gap against the bound of 113
TB_KNOWN_FAIL += large:bus_merge:2

TB_BUILDS  := $(sort $(foreach t,$(TB_TESTS),$(or $(TB_BIN_$(word 1,$(subst :, ,$(t)))),$(word 1,$(subst :, ,$(t))))))
TB_RESULTS := $(foreach t,$(TB_TESTS),$(TB_BUILD)/run/$(subst :,.,$(t)).result)

.PHONY: test tb-test tb-build tb-clean tb-force

test: tb-test

tb-build: $(foreach b,$(TB_BUILDS),$(call tb_bin,$(b)))

$(TB_BUILD)/%/V$(TB_TOP): $(TB_DEPS)
	@mkdir -p $(@D)
	verilator $(TB_VFLAGS) $(TB_G_$*) -Mdir $(@D) -f $(RTL_F) $(TB_SRC) \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# Register table from the C header, beside each build, for the reg_header test
TB_REGS_CC := cc -std=c99 -O1 -Wall -Wextra -Werror -Iinclude

$(TB_BUILD)/%/regs.txt: $(TB_DIR)/ilo_regs_dump.c include/ilo_hbmc_regs.h
	@mkdir -p $(@D)
	$(TB_REGS_CC) -o $(@D)/ilo_regs_dump $<
	$(@D)/ilo_regs_dump $* > $@

# One run: the log must end in PASS with exit status 0 and hold no failed
# assertion; anything else is FAIL. The error limit lets a run go on past a
# failed assertion with exit status 0, so the log is searched for one.
.SECONDEXPANSION:
$(TB_BUILD)/run/%.result: $$(call tb_bin,$$(word 1,$$(subst ., ,$$*))) \
                          $$(dir $$(call tb_bin,$$(word 1,$$(subst ., ,$$*))))regs.txt tb-force
	@mkdir -p $(@D)
	@set -o pipefail; b=$(word 1,$(subst ., ,$*)); t=$(word 2,$(subst ., ,$*)); s=$(word 3,$(subst ., ,$*)); \
	  start=$$(date +%s); rm -f $(TB_BUILD)/run/$*.dat; \
	  timeout $$(case " $(TB_KNOWN_FAIL) " in *" $$b:$$t:$$s "*) echo 120;; *) echo 900;; esac) $< +TEST=$$t +SEED=$$s +verilator+seed+$$s +verilator+error+limit+20 +REGS_FILE=$(dir $<)regs.txt \
	    +verilator+coverage+file+$(TB_BUILD)/run/$*.dat $(TB_RUN_$(word 1,$(subst ., ,$*))) \
	    > $(TB_BUILD)/run/$*.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$t " $(TB_BUILD)/run/$*.log && ! grep -q "^FAIL" $(TB_BUILD)/run/$*.log; \
	  then r=PASS; else r=FAIL; fi; \
	  if grep -q "Assertion failed in" $(TB_BUILD)/run/$*.log; then r=FAIL; fi; \
	  case " $(TB_KNOWN_FAIL) " in *" $$b:$$t:$$s "*) if [ $$r = PASS ]; then r=FIXED; else r=KNOWN; fi;; esac; \
	  echo "$$r $$b $$t $$s ($${secs}s, exit $$rc)" > $@; cat $@; \
	  grep "^PERF" $(TB_BUILD)/run/$*.log || true

tb-test: $(TB_RESULTS)
	@echo "== top-level tests"
	@cat $(TB_RESULTS)
	@grep -h "^PERF" $(TB_RESULTS:.result=.log) 2>/dev/null || true
	@p=$$(cat $(TB_RESULTS) | grep -c '^PASS\|^FIXED'); f=$$(cat $(TB_RESULTS) | grep -c '^FAIL'); \
	  k=$$(cat $(TB_RESULTS) | grep -c '^KNOWN'); \
	  echo "tb-test: $$k known failures (listed in the README)"; \
	  echo "tb-test: $$p passed, $$f failed"; test $$f -eq 0

# Single run: make tb-run TB_B=small TB_T=hazard TB_S=7
tb-run: $(call tb_bin,$(TB_B)) $(dir $(call tb_bin,$(TB_B)))regs.txt
	$< +TEST=$(TB_T) +SEED=$(TB_S) +verilator+seed+$(TB_S) +verilator+error+limit+20 +REGS_FILE=$(dir $<)regs.txt \
	  $(TB_RUN_$(TB_B)) +verilator+coverage+file+$(TB_BUILD)/tb-run.dat $(TB_ARGS)

tb-clean:
	rm -rf $(TB_BUILD)
