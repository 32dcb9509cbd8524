# Synthesis and pre-placement timing of the large build (make synth)

BUILD       ?= build
FLOW_HOME   ?= /opt/orfs/flow
SYNTH_DIR   ?= $(abspath $(BUILD)/synth)
SYNTH_FLOW  := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYNTH_DIR)

.PHONY: synth

synth:
	nice -n 10 $(SYNTH_FLOW) synth
	rm -f $(SYNTH_DIR)/reports/asap7/ilo_hbmc/base/ilo_sta.txt
	$(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=1_3_sta
	python3 syn/check_synth.py $(SYNTH_DIR)
