# Top-level runs with the register-file macro models behind every RAM (make test-ram-macro)

RAM_MACRO_BUILD := $(BUILD)/ram_macro
RAM_MACRO_SRC   := rtl/prim/ilo_ram_tiled.sv $(addprefix syn/models/,fakeregfile_64x64.v fakeregfile_128x64.v fakeregfile_32x46.v)

# Built like the netlist testbench, so unknown values in the models turn random
RAM_MACRO_VFLAGS := $(filter-out $(TB_COV),$(TB_VFLAGS)) --x-assign unique -DILO_RAM_MACRO

# Runs, build:test:seed. Every run starts from random state, and
# random_recovery also gets caught link errors, as on the netlist.
RAM_MACRO_TESTS := $(foreach b,small large,$(b):random_recovery:1 $(b):random:1 $(b):alert_write:1 \
                     $(b):merge_link_fail:1 $(b):link_retry:1 $(b):partial:1)
RAM_MACRO_ARGS_random_recovery := +LINK_RATE=0.01

RAM_MACRO_RESULTS := $(foreach t,$(RAM_MACRO_TESTS),$(RAM_MACRO_BUILD)/run/$(subst :,.,$(t)).result)

.PHONY: test-ram-macro

test-ram-macro: $(RAM_MACRO_RESULTS)
	@echo "== top-level tests with the RAM macro models"
	@cat $(RAM_MACRO_RESULTS)
	@p=$$(cat $(RAM_MACRO_RESULTS) | grep -c '^PASS'); f=$$(cat $(RAM_MACRO_RESULTS) | grep -c '^FAIL'); \
	  echo "test-ram-macro: $$p passed, $$f failed"; test $$f -eq 0

$(RAM_MACRO_BUILD)/%/V$(TB_TOP): $(TB_DEPS) $(RAM_MACRO_SRC)
	@mkdir -p $(@D)
	verilator $(RAM_MACRO_VFLAGS) $(TB_G_$*) -Mdir $(@D) -f $(RTL_F) $(RAM_MACRO_SRC) $(TB_SRC) \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# A read and a write of one row at the same edge has no defined result in
# the macro, so the model's warning fails the run even if the data was unused
$(RAM_MACRO_BUILD)/run/%.result: $$(RAM_MACRO_BUILD)/$$(word 1,$$(subst ., ,$$*))/V$(TB_TOP) \
                                 $$(TB_BUILD)/$$(word 1,$$(subst ., ,$$*))/regs.txt tb-force
	@mkdir -p $(@D)
	@b=$(word 1,$(subst ., ,$*)); t=$(word 2,$(subst ., ,$*)); s=$(word 3,$(subst ., ,$*)); \
	  start=$$(date +%s); log=$(RAM_MACRO_BUILD)/run/$*.log; \
	  timeout 900 $< +TEST=$$t +SEED=$$s +verilator+seed+$$s +verilator+error+limit+20 +verilator+rand+reset+2 \
	    +REGS_FILE=$(TB_BUILD)/$$b/regs.txt $(RAM_MACRO_ARGS_$(word 2,$(subst ., ,$*))) > $$log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$t " $$log && ! grep -q "^FAIL" $$log && \
	     ! grep -q "read and write of row" $$log; then r=PASS; else r=FAIL; fi; \
	  echo "$$r $$b $$t $$s ($${secs}s, exit $$rc)" > $@; cat $@
