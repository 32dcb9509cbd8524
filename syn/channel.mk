# OpenROAD flow configuration of one channel of the large build

include $(dir $(DESIGN_CONFIG))/config.mk

export DESIGN_NAME            = ilo_channel
export VERILOG_TOP_PARAMS     = $(ILO_CHANNEL_PARAMS)
export SYNTH_BLACKBOXES       =
