# Proofs of the ordering, chain, retry and refresh blocks, and the same
# properties as concurrent assertions in a random Verilator run

FV_HARNESS := fifo age rr rob hazard refresh retry
FV_BUILD   := $(abspath $(BUILD))/formal
FV_SRC     := $(foreach h,$(FV_HARNESS),dv/formal/ilo_$(h)_fv.sv) dv/formal/ilo_fv_sim.sv

# One proof per sby task, named harness-task. Each runs on its own, so
# make -j runs them side by side. retry-rank and retry-replay assume
# invariants that retry-once and retry-rank prove, so they count only
# together with those.
FV_PROOFS  := fifo age rr \
              rob-order rob-last rob-alloc rob-leak rob-progress \
              hazard-hold hazard-release hazard-waited hazard-line \
              refresh-debt \
              retry-once retry-order retry-rank retry-replay

FV_TIMEOUT := 1200

# Proofs that are not decided on the design as it stands. Each still runs,
# with a short limit, and reports KNOWN while it is undecided or fails and
# FIXED once it passes (then take it off this list). Neither fails the target.
FORMAL_KNOWN :=
FV_KNOWN_TIMEOUT := 300

# Assertions of the simulation run that fail on the design as it stands,
# reported like FORMAL_KNOWN. The run goes on past them, and any other error
# still fails the target.
FV_SIM_KNOWN :=

# Harnesses whose tasks share one read of the design. Reading and preparing
# the retry engine takes about a minute, so it is done once and every task
# starts from the saved netlist.
FV_SHARED  := retry

.PHONY: formal formal-prove formal-sim

formal: formal-prove formal-sim

# Anything but PASS from sby (a failed, undecided or timed-out proof, or a
# tool error) fails the target, unless the proof is in FORMAL_KNOWN
formal-prove: $(foreach p,$(FV_PROOFS),$(FV_BUILD)/$(p).status)
	@fail=0; known=0; for p in $(FV_PROOFS); do \
	  read result seconds < $(FV_BUILD)/$$p.status; \
	  case " $(FORMAL_KNOWN) " in \
	    *" $$p "*) if [ "$$result" = PASS ]; then result=FIXED; \
	               else result="KNOWN-$$result"; known=$$((known + 1)); fi;; \
	    *) test "$$result" = PASS || fail=1;; \
	  esac; \
	  printf "formal %-16s %-17s %5ss\n" $$p $$result $$seconds; \
	done; \
	echo "formal: $$known known (listed in the README)"; exit $$fail

$(FV_BUILD)/%.status: FORCE
	@mkdir -p $(FV_BUILD)
	@h=$(word 1,$(subst -, ,$*)); t=$(word 2,$(subst -, ,$*)); start=$$(date +%s); \
	  limit=$(if $(filter $*,$(FORMAL_KNOWN)),$(FV_KNOWN_TIMEOUT),$(FV_TIMEOUT)); \
	  case " $(FV_SHARED) " in *" $$h "*) dir=$(FV_BUILD)/shared;; *) dir=dv/formal;; esac; \
	  (cd $$dir && timeout $$limit sby -f -d $(FV_BUILD)/$* ilo_$${h}_fv.sby $$t \
	    > $(FV_BUILD)/$*.log 2>&1); \
	  if grep -q "DONE (PASS" $(FV_BUILD)/$*.log; then result=PASS; \
	  elif grep -q "DONE (FAIL" $(FV_BUILD)/$*.log; then result=FAIL; \
	  else result=UNDECIDED; fi; \
	  echo "$$result $$(( $$(date +%s) - start ))" > $@

# Shared read: the design read and prepared once, beside a copy of the sby
# file, which reads the saved netlist
$(foreach h,$(FV_SHARED),$(foreach p,$(filter $(h)-%,$(FV_PROOFS)),$(eval $(FV_BUILD)/$(p).status: $(FV_BUILD)/shared/ilo_$(h)_fv.il)))

$(FV_BUILD)/shared/ilo_%_fv.il: dv/formal/ilo_%_fv.sv dv/formal/ilo_%_fv.sby $(RTL_F) $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(RTL_F))
	@mkdir -p $(@D)
	@cp dv/formal/ilo_$*_fv.sby $(@D)/
	@yosys -q -l $(@D)/ilo_$*_fv.log -p 'read_slang -DFORMAL -DSYNTHESIS -f $(RTL_F) $< --top ilo_$*_fv; prep -top ilo_$*_fv; write_rtlil $@' \
	  > /dev/null 2>&1 || (tail -20 $(@D)/ilo_$*_fv.log; exit 1)

.PHONY: FORCE
FORCE:

formal-sim: $(FV_BUILD)/sim/Vilo_fv_sim
	@log=$(FV_BUILD)/sim/run.log; $< +SEED=1 +verilator+error+limit+1000000 > $$log 2>&1; rc=$$?; \
	  grep -E "^(refresh|retry):" $$log; tail -2 $$log; known="$(FV_SIM_KNOWN)"; \
	  for a in $$known; do n=$$(grep -c "Assertion failed in [^:]*\.$$a:" $$log); \
	    if [ $$n -eq 0 ]; then echo "formal-sim $$a FIXED"; else echo "formal-sim $$a KNOWN-FAIL in $$n cycles"; fi; \
	  done; \
	  test $$rc -eq 0 && grep -q "^PASS ilo_fv_sim" $$log && \
	  ! grep "%Error" $$log | grep -qv -E "Assertion failed in [^:]*\.($$(echo $$known | tr ' ' '|')):"

$(FV_BUILD)/sim/Vilo_fv_sim: $(RTL_F) $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(RTL_F)) $(FV_SRC)
	@mkdir -p $(@D)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  --top-module ilo_fv_sim -Mdir $(@D) -f $(RTL_F) $(FV_SRC) \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
