# OpenROAD flow configuration of the small build, synthesized whole

include $(dir $(DESIGN_CONFIG))/config.mk

export SYNTH_BLACKBOXES   =
export ILO_CHANNEL_PARAMS = NUM_SID 1 RD_ENTRIES 32 WR_ENTRIES 16 ROB_SLOTS 32 ADDR_W 29
export VERILOG_TOP_PARAMS = NUM_PC 1 $(ILO_CHANNEL_PARAMS)
