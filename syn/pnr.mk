# Layout of the small build, unit by unit (make pnr)

PNR_DIR    ?= $(abspath $(BUILD))/pnr
PNR_CORES  ?= $(shell nproc)
PNR_MAKE   := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$(PNR_DIR) \
              DESIGN_CONFIG=$(abspath syn/pnr_config.mk) FLOW_VARIANT=small NUM_CORES=$(PNR_CORES) KLAYOUT_CMD=

# Units in order of size, largest first, with their small-build parameters
PNR_UNITS  ?= ilo_sched ilo_retry ilo_rd_return ilo_axi_rd ilo_bank_state ilo_wr_data \
              ilo_axi_wr ilo_timing ilo_regs ilo_refresh ilo_cmd_issue ilo_phy_seq \
              ilo_scrub ilo_dead_pin ilo_enq

PNR_PARAMS_ilo_sched      := NUM_SID 1 RD_ENTRIES 16 WR_ENTRIES 8
PNR_PARAMS_ilo_axi_rd     := ADDR_W 29 ROB_SLOTS 32
PNR_PARAMS_ilo_axi_wr     := ADDR_W 29
PNR_PARAMS_ilo_scrub      := ADDR_W 29
PNR_PARAMS_ilo_regs       := NUM_PC 1 NUM_SID 1 WR_ENTRIES 16
PNR_PARAMS_ilo_phy_seq    := NUM_PC 1
PNR_PARAMS_ilo_rd_return  :=
PNR_PARAMS_ilo_wr_data    :=
PNR_PARAMS_ilo_dead_pin   :=
PNR_UTIL_ilo_enq          := 20
# At 40 % the register block missed setup by 2.4 ps on a flop-to-port path
PNR_UTIL_ilo_regs         := 30
PNR_UTIL_ilo_wr_data      := 15
PNR_HALO_ilo_wr_data      := 8 8
# Hold repair to a margin, for a unit whose hold slack after the clock tree
# fell below zero again once the routes were extracted
PNR_HOLD_ilo_cmd_issue    := 20
PNR_HOLD_ilo_rd_return    := 20
# The write data path hits the resizer's buffer limit at 20 ps, so a smaller margin
PNR_HOLD_ilo_wr_data      := 8
pnr_params = $(if $(filter undefined,$(origin PNR_PARAMS_$(1))),NUM_SID 1,$(PNR_PARAMS_$(1)))

# Instance of each unit in the small build
pnr_path = $(if $(filter ilo_regs ilo_phy_seq,$(1)),u_$(1:ilo_%=%),$(if $(filter ilo_scrub,$(1)),g_pc[0].u_scrub,g_pc[0].u_channel/u_$(1:ilo_%=%)))

# The small build synthesized whole, whose timing gives the unit budgets
SMALL_DIR     ?= $(abspath $(BUILD))/small
SMALL_NETLIST := $(SMALL_DIR)/results/asap7/ilo_hbmc/small/1_2_yosys.v

$(SMALL_NETLIST): $(RTL_F) $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(RTL_F)) syn/small.mk syn/config.mk
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$(SMALL_DIR) KLAYOUT_CMD= \
	  DESIGN_CONFIG=$(abspath syn/small.mk) FLOW_VARIANT=small $@

# Slow-corner libraries give the max budgets, fast-corner ones the min budgets
BUDGET_LIBS_WC := $(foreach c,AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
                    SIMPLE_RVT_SS_nldm_211120,$(ASAP7_LIB)/asap7sc7p5t_$(c).lib.gz) \
                  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(UNIT_MACRO_LIBS)
BUDGET_LIBS_BC := $(foreach c,AO_RVT_FF_nldm_211120 INVBUF_RVT_FF_nldm_220122 OA_RVT_FF_nldm_211120 \
                    SIMPLE_RVT_FF_nldm_211120,$(ASAP7_LIB)/asap7sc7p5t_$(c).lib.gz) \
                  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib $(UNIT_MACRO_LIBS)

PNR_BUDGETS := $(PNR_DIR)/budgets/done

$(PNR_BUDGETS): $(SMALL_NETLIST) syn/pnr_budget.tcl syn/constraint.sdc
	@mkdir -p $(@D)
	for corner in WC BC; do \
	  BUDGET_DIR=$(@D) BUDGET_CORNER=$$corner SMALL_NETLIST=$(SMALL_NETLIST) \
	  BLOCK_SDC=$(abspath syn/constraint.sdc) \
	  BUDGET_LIBS="$$(test $$corner = WC && echo '$(BUDGET_LIBS_WC)' || echo '$(BUDGET_LIBS_BC)')" \
	  BUDGET_UNITS="$(foreach u,$(PNR_UNITS),$(u) $(call pnr_path,$(u)))" BUDGET_BY_PORT="ilo_sched" \
	    sta -no_splash -exit syn/pnr_budget.tcl > $(@D)/budget_$$corner.log 2>&1 || exit 1; \
	  grep '^budget ' $(@D)/budget_$$corner.log; \
	done
	touch $@

# Committed budgets (syn/budgets), the derived ones with a guard band. Only
# units whose budgets no longer hold, or have none, get new files, because
# new files make their layout records stale. PNR_BUDGETS_ALL=1 writes every
# unit's files.
# Ports wired straight to the block's own pins. Their budgets are the
# block's IO budgets, which no other unit moves, and a guard on both ends of
# the APB read path would count twice against a path the block fixes.
PNR_BLOCK_PORTS := ilo_regs:apb_i,apb_o

pnr-budgets: $(PNR_BUDGETS)
	python3 syn/check_budgets.py write --fresh $(PNR_DIR)/budgets $(if $(filter 1,$(PNR_BUDGETS_ALL)),--all) \
	  --block-ports "$(PNR_BLOCK_PORTS)" $(PNR_UNITS)

pnr-budget-check: $(PNR_BUDGETS)
	python3 syn/check_budgets.py check --fresh $(PNR_DIR)/budgets $(PNR_UNITS)

.PHONY: pnr pnr-budgets pnr-budget-check $(addprefix pnr-,$(PNR_UNITS))

# Result records (syn/pnr_records), each with a hash over everything its
# unit's run read. make pnr checks the budgets first, lays out every unit
# whose record is missing, failing or stale, and then passes only if every
# record is current and passing.
comma := ,
empty :=
space := $(empty) $(empty)
pnr_settings    = $(strip util $(or $(PNR_UTIL_$(1)),default) halo $(or $(PNR_HALO_$(1)),default) \
                    $(if $(PNR_HOLD_$(1)),hold $(PNR_HOLD_$(1))))
pnr_record_args = --params "$(call pnr_params,$(1))" --settings "$(call pnr_settings,$(1))"
pnr_record_spec = $(1):$(subst $(space),$(comma),$(strip $(call pnr_params,$(1)))):$(subst $(space),$(comma),$(call pnr_settings,$(1)))

pnr: pnr-budget-check
	$(foreach u,$(PNR_UNITS),python3 syn/pnr_record.py current $(u) $(call pnr_record_args,$(u)) || \
	  $(MAKE) --no-print-directory pnr-$(u) || true;)
	python3 syn/pnr_record.py check $(foreach u,$(PNR_UNITS),$(call pnr_record_spec,$(u)))

# Each unit from RTL to the final report, without the GDS, then its timing
# before placement and after routing, then its record. A unit starts from
# nothing unless PNR_RESUME=1 and its inputs are those of the run before.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(PNR_BUDGETS)
	python3 syn/check_budgets.py check --fresh $(PNR_DIR)/budgets $*
	@mkdir -p $(PNR_DIR)/records
	python3 syn/pnr_record.py hash $* $(call pnr_record_args,$*) > $(PNR_DIR)/records/$*.now
	if [ "$(PNR_RESUME)" != 1 ] || ! cmp -s $(PNR_DIR)/records/$*.now $(PNR_DIR)/records/$*.start; then \
	  rm -rf $(foreach d,results logs reports objects,$(PNR_DIR)/$(d)/asap7/$*); \
	fi
	mv $(PNR_DIR)/records/$*.now $(PNR_DIR)/records/$*.start
	status=0; \
	$(PNR_MAKE) PNR_UNIT=$* PNR_PARAMS="$(call pnr_params,$*)" PNR_UTILIZATION=$(PNR_UTIL_$*) \
	  PNR_HALO="$(PNR_HALO_$*)" $(if $(PNR_HOLD_$*),HOLD_SLACK_MARGIN=$(PNR_HOLD_$*)) \
	  $(PNR_DIR)/logs/asap7/$*/small/6_report.log || status=$$?; \
	for stage in synth final; do \
	  test $$status -eq 0 || break; \
	  $(PNR_MAKE) PNR_UNIT=$* PNR_PARAMS="$(call pnr_params,$*)" PNR_STAGE=$$stage \
	    run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=ilo_sta_$$stage > /dev/null || status=$$?; \
	done; \
	python3 syn/pnr_record.py write $* $(call pnr_record_args,$*) --work $(PNR_DIR) \
	  --start-hash $(PNR_DIR)/records/$*.start --flow-status $$status

# Timing after global routing alone, for a unit whose detailed routing has
# not finished (make pnr-grt-<unit>); it reports and never passes a unit
pnr-grt-%:
	for stage in synth grt; do \
	  $(PNR_MAKE) PNR_UNIT=$* PNR_PARAMS="$(call pnr_params,$*)" PNR_STAGE=$$stage \
	    run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=ilo_sta_$$stage > /dev/null || exit 1; \
	done
	cat $(PNR_DIR)/reports/asap7/$*/small/ilo_pnr_grt.txt
