# Checks of the synthesized small build (make netlist-check)

NETLIST_DIR   ?= $(abspath $(BUILD))/netlist
# The same synthesis as the port budgets of make pnr
NETLIST_WORK  := $(SMALL_DIR)
NETLIST_OWN   := $(NETLIST_WORK)/results/asap7/ilo_hbmc/small/1_2_yosys.v
# NETLIST=<path> checks an existing netlist and skips the synthesis
NETLIST       ?=
NETLIST_FILE  := $(abspath $(or $(NETLIST),$(NETLIST_OWN)))

NETLIST_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_LIBS  := $(addprefix $(NETLIST_CELLS)/,asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                   asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
                   asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v) \
                 $(addprefix syn/models/,fakeregfile_64x64.v fakeregfile_128x64.v fakeregfile_32x46.v)
# Verilator runs the flip-flops from syn/models/asap7_dff.v instead of the PDK's
# UDP tables, which it turns into blocking updates that let a value pass two
# flops in one clock edge. Icarus keeps the PDK models for the reset from X.
NETLIST_VLIBS := $(filter-out %/asap7sc7p5t_SEQ_RVT_TT_220101.v,$(NETLIST_LIBS)) syn/models/asap7_dff.v

# Top-level run on the netlist. random_recovery has alerts on every seed, and
# the caught link errors added by +LINK_RATE give it link retries.
NETLIST_TEST  ?= random_recovery
NETLIST_SEED  ?= 1
NETLIST_LINK  ?= 0.01
NETLIST_LIMIT ?= 7200

NETLIST_TB    := $(NETLIST_DIR)/tb/V$(TB_TOP)
NETLIST_PKGS  := $(shell grep '_pkg\.sv$$' $(RTL_F))
# The netlist gives about 800 MB of C++. Verilator joins it into one file
# per build job by default, and gcc had not finished those at -O1 after ten
# minutes, so every file is compiled alone and without optimization.

# A port width that differs between the testbench and the netlist shows only
# as a WIDTH warning, so those are turned back on after -Wno-lint and fail
# the build
NETLIST_VFLAGS := --binary --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique \
                  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wwarn-WIDTHEXPAND -Wwarn-WIDTHTRUNC \
                  -Irtl/prim -I$(TB_DIR) --top-module $(TB_TOP) -DILO_NETLIST $(SMALL_G) \
                  --build-jobs 2 --output-groups 0 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

NETLIST_RESET_TB := dv/netlist/ilo_netlist_reset_tb.sv

.PHONY: netlist-check netlist-synth netlist-sim netlist-reset netlist-force

# Both checks run even when the first fails. A check that left no result
# did not run, which fails like a check that failed.
netlist-check:
	@rm -f $(NETLIST_DIR)/sim.result $(NETLIST_DIR)/reset.result
	$(if $(NETLIST),,$(MAKE) --no-print-directory netlist-synth)
	-$(MAKE) --no-print-directory netlist-sim
	-$(MAKE) --no-print-directory netlist-reset
	@echo "== netlist checks of $(NETLIST_FILE)"
	@fail=0; for c in sim reset; do \
	  if [ -s $(NETLIST_DIR)/$$c.result ]; then cat $(NETLIST_DIR)/$$c.result; \
	  else echo "FAIL netlist $$c: did not run"; fail=1; fi; \
	  if grep -q '^FAIL' $(NETLIST_DIR)/$$c.result 2>/dev/null; then fail=1; fi; \
	done; \
	if [ $$fail -eq 0 ]; then echo "netlist-check: both checks passed"; else echo "netlist-check: FAIL"; fi; \
	exit $$fail

netlist-synth:
	@mkdir -p $(NETLIST_DIR)
	$(SYNTH_TIME) -o $(NETLIST_DIR)/synth.time \
	  $(SYNTH_MAKE) WORK_HOME=$(NETLIST_WORK) DESIGN_CONFIG=$(abspath syn/small.mk) FLOW_VARIANT=small synth
	@cat $(NETLIST_DIR)/synth.time

# The path of the netlist in use, rewritten only when it changes, so that
# another NETLIST= rebuilds the testbench even if its file is older
$(NETLIST_DIR)/netlist.path: netlist-force
	@mkdir -p $(@D)
	@echo "$(NETLIST_FILE)" | cmp -s - $@ || echo "$(NETLIST_FILE)" > $@

netlist-present:
	@test -s $(NETLIST_FILE) || { echo "FAIL netlist: no netlist at $(NETLIST_FILE)"; exit 1; }
	@for f in $(sort $(NETLIST_LIBS) $(NETLIST_VLIBS)); do test -s $$f || { echo "FAIL netlist: no cell model $$f"; exit 1; }; done

.PHONY: netlist-present

$(NETLIST_TB): $(NETLIST_DIR)/netlist.path $(NETLIST_FILE) $(TB_SRC) $(wildcard $(TB_DIR)/ilo_tests*.sv) \
               $(NETLIST_PKGS) $(NETLIST_VLIBS) | netlist-present
	@mkdir -p $(@D)
	$(SYNTH_TIME) -o $(@D)/build.time \
	  verilator $(NETLIST_VFLAGS) -Mdir $(@D) $(NETLIST_PKGS) $(TB_SRC) $(NETLIST_FILE) $(NETLIST_VLIBS) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	@cat $(@D)/build.time
	@if grep -q "port connection '.*' expects" $(@D)/build.log; then \
	  grep -A3 "port connection '.*' expects" $(@D)/build.log | head -20; rm -f $@; \
	  echo "FAIL netlist: port widths of the netlist differ from the small build"; exit 1; fi

# The run must pass, and its log must show at least one alert replay and one
# link retry, or it did not test what it is here for
netlist-sim: netlist-present $(NETLIST_TB)
	@set -o pipefail; log=$(NETLIST_DIR)/sim.log; t=$(NETLIST_TEST); s=$(NETLIST_SEED); \
	  start=$$(date +%s); \
	  $(SYNTH_TIME) -o $(NETLIST_DIR)/sim.time timeout $(NETLIST_LIMIT) $(NETLIST_TB) +TEST=$$t +SEED=$$s \
	    +verilator+seed+$$s +verilator+rand+reset+2 +verilator+error+limit+20 +LINK_RATE=$(NETLIST_LINK) \
	    > $$log 2>&1; rc=$$?; secs=$$(( $$(date +%s) - start )); \
	  replays=$$(grep -c 'first replay after' $$log); \
	  link=$$(grep '^LINK PC0: ' $$log | sed -n 's/.*CNT_ALERT \([0-9]*\), CNT_LINK_RETRY \([0-9]*\)$$/\1 \2/p'); \
	  alerts=$${link% *}; retries=$${link#* }; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS $$t " $$log || grep -q '^FAIL' $$log; then r="FAIL"; why="no PASS line"; \
	  elif [ -z "$$link" ]; then r=FAIL; why="no LINK line"; \
	  elif [ "$$replays" -eq 0 ] || [ "$$alerts" -eq 0 ]; then r=FAIL; why="no alert replay"; \
	  elif [ "$$retries" -eq 0 ]; then r=FAIL; why="no link retry"; \
	  else r=PASS; why="$$alerts alerts, $$replays replays seen, $$retries link retries"; fi; \
	  cycles=$$(sed -n 's/^PASS .* cycles=\([0-9]*\) .*/\1/p' $$log); \
	  echo "$$r netlist $$t $$s: $$why ($${cycles:-?} cycles, $${secs}s, exit $$rc)" | tee $(NETLIST_DIR)/sim.result; \
	  cat $(NETLIST_DIR)/sim.time; test $$r = PASS

# Icarus from all-unknown state. Any port width warning fails, because the
# bench types in the widths of the small build.
netlist-reset: netlist-present
	@mkdir -p $(NETLIST_DIR)/reset
	@set -o pipefail; d=$(NETLIST_DIR)/reset; \
	  iverilog -g2012 -o $$d/reset.vvp -s ilo_netlist_reset_tb $(NETLIST_RESET_TB) $(NETLIST_FILE) $(NETLIST_LIBS) \
	    > $$d/build.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || grep -q 'of module .* expects [0-9]* bit' $$d/build.log; then \
	    grep -v 'ifnone with an edge-sensitive path' $$d/build.log | head -20; \
	    echo "FAIL netlist reset: the Icarus bench does not build" | tee $(NETLIST_DIR)/reset.result; exit 1; fi; \
	  start=$$(date +%s); \
	  timeout $(NETLIST_LIMIT) vvp -n $$d/reset.vvp > $$d/run.log 2>&1; rc=$$?; secs=$$(( $$(date +%s) - start )); \
	  grep -E '^(ERROR|netlist reset)' $$d/run.log | head -25; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS netlist_reset' $$d/run.log && ! grep -q '^FAIL' $$d/run.log; \
	  then r=PASS; else r=FAIL; fi; \
	  echo "$$r netlist reset from X: $$(sed -n 's/^netlist reset: //p' $$d/run.log) ($${secs}s, exit $$rc)" \
	    | tee $(NETLIST_DIR)/reset.result; test $$r = PASS
