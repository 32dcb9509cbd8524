# Synthesis and pre-placement timing of the large build (make synth)

BUILD       ?= build
FLOW_HOME   ?= /opt/orfs/flow
SYNTH_DIR   ?= $(abspath $(BUILD)/synth)
# Synthesis and timing never run KLayout, so the flow is told there is none.
# Otherwise every make level of the flow asks `klayout -v` for its version,
# and that query has hung on a loaded machine.
SYNTH_MAKE  := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$(SYNTH_DIR) KLAYOUT_CMD=
SYNTH_FLOW  := $(SYNTH_MAKE) DESIGN_CONFIG=$(abspath syn/config.mk)
SYNTH_TIME  := /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.'

CHANNEL_NETLIST := $(SYNTH_DIR)/results/asap7/ilo_channel/base/1_2_yosys.v
TOP_NETLIST     := $(SYNTH_DIR)/results/asap7/ilo_hbmc/top/1_2_yosys.v
SYNTH_LOGS      := $(SYNTH_DIR)/logs/asap7/ilo_hbmc/base

.PHONY: synth

# Channel once, top with the channels as blackboxes, then the two netlists
# joined into the database that is timed
synth:
	$(SYNTH_MAKE) DESIGN_CONFIG=$(abspath syn/channel.mk) $(CHANNEL_NETLIST)
	$(SYNTH_FLOW) FLOW_VARIANT=top $(TOP_NETLIST)
	$(SYNTH_FLOW) SYNTH_NETLIST_FILES="$(CHANNEL_NETLIST) $(TOP_NETLIST)" synth
	rm -f $(SYNTH_DIR)/reports/asap7/ilo_hbmc/base/ilo_sta.txt $(SYNTH_LOGS)/1_3_sta.log
	$(SYNTH_TIME) -a -o $(SYNTH_LOGS)/1_3_sta.log \
	  $(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=1_3_sta
	python3 syn/check_synth.py $(SYNTH_DIR)

# Synthesis and timing of one unit alone (make synth-unit), for iterating on
# paths without the whole flow: make synth-unit UNIT=ilo_sched UNIT_BUILD=large

UNIT        ?= ilo_channel
UNIT_BUILD  ?= small
UNIT_DIR    := $(abspath $(BUILD))/synth_unit/$(UNIT).$(UNIT_BUILD)

# Parameters of the unit for each build
UNIT_G_ilo_channel.large := -GNUM_SID=4 -GRD_ENTRIES=96 -GWR_ENTRIES=48 -GROB_SLOTS=128 -GADDR_W=31
UNIT_G_ilo_channel.small := -GNUM_SID=1 -GRD_ENTRIES=32 -GWR_ENTRIES=16 -GROB_SLOTS=32 -GADDR_W=29
UNIT_G_ilo_sched.large   := -GNUM_SID=4 -GRD_ENTRIES=96 -GWR_ENTRIES=48
UNIT_G_ilo_sched.small   := -GNUM_SID=1 -GRD_ENTRIES=32 -GWR_ENTRIES=16
UNIT_G_num_sid.large     := -GNUM_SID=4
UNIT_G_num_sid.small     := -GNUM_SID=1
UNIT_G ?= $(or $(UNIT_G_$(UNIT).$(UNIT_BUILD)),$(UNIT_G_num_sid.$(UNIT_BUILD)))

# Slow-corner libraries of the platform, unpacked for ABC
ASAP7_LIB   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
UNIT_LIB_DIR := $(abspath $(BUILD))/synth_unit/lib
UNIT_CELLS  := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
               SIMPLE_RVT_SS_nldm_211120
UNIT_LIBS   := $(foreach c,$(UNIT_CELLS),$(UNIT_LIB_DIR)/asap7sc7p5t_$(c).lib) \
               $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
UNIT_MACRO_LIBS := $(foreach m,fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46,$(ASAP7_LIB)/$(m).lib)

.PHONY: synth-unit

$(UNIT_LIB_DIR)/%.lib: $(ASAP7_LIB)/%.lib.gz
	@mkdir -p $(@D)
	gunzip -c $< > $@

synth-unit: $(UNIT_LIBS)
	@mkdir -p $(UNIT_DIR)
	printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 4\n' > $(UNIT_DIR)/abc.constr
	UNIT=$(UNIT) UNIT_DIR=$(UNIT_DIR) UNIT_G="$(UNIT_G)" UNIT_LIBS="$(UNIT_LIBS)" \
	  UNIT_MACRO_LIBS="$(UNIT_MACRO_LIBS)" \
	  yosys -q -l $(UNIT_DIR)/synth.log -c syn/unit_synth.tcl
	UNIT=$(UNIT) UNIT_DIR=$(UNIT_DIR) UNIT_LIBS="$(UNIT_LIBS)" UNIT_MACRO_LIBS="$(UNIT_MACRO_LIBS)" \
	  sta -no_splash -exit syn/unit_sta.tcl > $(UNIT_DIR)/sta.log 2>&1
	@cat $(UNIT_DIR)/summary.txt
