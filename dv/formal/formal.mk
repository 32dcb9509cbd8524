# Proofs of the ordering, chain, retry and refresh blocks, and the same
# properties as concurrent assertions in a random Verilator run

FV_HARNESS := fifo age rr rob hazard refresh retry
FV_BUILD   := $(abspath $(BUILD))/formal
FV_SRC     := $(foreach h,$(FV_HARNESS),dv/formal/ilo_$(h)_fv.sv) dv/formal/ilo_fv_sim.sv

# One proof per sby task, named harness-task. Each runs on its own, so
# make -j runs them side by side.
FV_PROOFS  := fifo age rr \
              rob-order rob-last rob-alloc rob-leak rob-progress \
              hazard-hold hazard-release hazard-waited hazard-line \
              refresh-debt \
              retry-once retry-order retry-replay

FV_TIMEOUT := 600

.PHONY: formal formal-prove formal-sim

formal: formal-prove formal-sim

# Anything but PASS from sby (a failed, undecided or timed-out proof, or a
# tool error) is a failure of the target
formal-prove: $(foreach p,$(FV_PROOFS),$(FV_BUILD)/$(p).status)
	@fail=0; for p in $(FV_PROOFS); do \
	  read result seconds < $(FV_BUILD)/$$p.status; \
	  printf "formal %-16s %-8s %5ss\n" $$p $$result $$seconds; \
	  test "$$result" = PASS || fail=1; \
	done; exit $$fail

$(FV_BUILD)/%.status: FORCE
	@mkdir -p $(FV_BUILD)
	@h=$(word 1,$(subst -, ,$*)); t=$(word 2,$(subst -, ,$*)); start=$$(date +%s); \
	  (cd dv/formal && timeout $(FV_TIMEOUT) sby -f -d $(FV_BUILD)/$* ilo_$${h}_fv.sby $$t \
	    > $(FV_BUILD)/$*.log 2>&1); \
	  if grep -q "DONE (PASS" $(FV_BUILD)/$*.log; then result=PASS; \
	  elif grep -q "DONE (FAIL" $(FV_BUILD)/$*.log; then result=FAIL; \
	  else result=UNDECIDED; fi; \
	  echo "$$result $$(( $$(date +%s) - start ))" > $@

.PHONY: FORCE
FORCE:

formal-sim: $(FV_BUILD)/sim/Vilo_fv_sim
	@$< +SEED=1 > $(FV_BUILD)/sim/run.log 2>&1; rc=$$?; tail -2 $(FV_BUILD)/sim/run.log; \
	  test $$rc -eq 0 && grep -q "^PASS ilo_fv_sim" $(FV_BUILD)/sim/run.log && ! grep -q "%Error" $(FV_BUILD)/sim/run.log

$(FV_BUILD)/sim/Vilo_fv_sim: $(RTL_F) $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(RTL_F)) $(FV_SRC)
	@mkdir -p $(@D)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  --top-module ilo_fv_sim -Mdir $(@D) -f $(RTL_F) $(FV_SRC) \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
