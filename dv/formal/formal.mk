# Proofs of the small ordering and arbitration blocks, and the same
# properties as concurrent assertions in a random Verilator run

FV_HARNESS := fifo age rr
FV_BUILD   := $(abspath $(BUILD))/formal
FV_RTL     := rtl/prim/ilo_fifo.sv rtl/prim/ilo_rr_arb.sv rtl/sched/ilo_sched_age.sv
FV_SRC     := $(foreach h,$(FV_HARNESS),dv/formal/ilo_$(h)_fv.sv) dv/formal/ilo_fv_sim.sv

.PHONY: formal formal-prove formal-sim

formal: formal-prove formal-sim

# Each proof is unbounded (abc pdr); anything but PASS fails the target
formal-prove:
	@mkdir -p $(FV_BUILD)
	@for h in $(FV_HARNESS); do \
	  (cd dv/formal && timeout 600 sby -f -d $(FV_BUILD)/$$h ilo_$${h}_fv.sby > $(FV_BUILD)/$$h.log 2>&1); \
	  if grep -q "DONE (PASS" $(FV_BUILD)/$$h.log; then echo "formal $$h: PASS"; \
	  else echo "formal $$h: FAIL"; grep "summary\|ERROR" $(FV_BUILD)/$$h.log | tail -8; exit 1; fi; \
	done

formal-sim: $(FV_BUILD)/sim/Vilo_fv_sim
	@$< +SEED=1 > $(FV_BUILD)/sim/run.log 2>&1; rc=$$?; tail -2 $(FV_BUILD)/sim/run.log; \
	  test $$rc -eq 0 && grep -q "^PASS ilo_fv_sim" $(FV_BUILD)/sim/run.log && ! grep -q "%Error" $(FV_BUILD)/sim/run.log

$(FV_BUILD)/sim/Vilo_fv_sim: $(FV_RTL) $(FV_SRC)
	@mkdir -p $(@D)
	verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  -Irtl/prim --top-module ilo_fv_sim -Mdir $(@D) $(FV_RTL) $(FV_SRC) \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
