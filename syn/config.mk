# OpenROAD flow configuration of the large build (default parameters)

ILO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM    = asap7
export DESIGN_NAME = ilo_hbmc
export WORK_HOME  ?= $(ILO_ROOT)/build/synth

# Sources
# ilo_ram_tiled replaces the behavioral RAMs in this flow only, so it is not
# in the simulation file list
export VERILOG_FILES = $(addprefix $(ILO_ROOT)/,$(filter %.sv,$(shell cat $(ILO_ROOT)/rtl/ilo_hbmc.f))) \
                       $(ILO_ROOT)/rtl/prim/ilo_ram_tiled.sv
export VERILOG_INCLUDE_DIRS = $(ILO_ROOT)/rtl/prim
export VERILOG_DEFINES      = -D ILO_RAM_MACRO
export SDC_FILE             = $(ILO_ROOT)/syn/constraint.sdc

# Both channels have the same parameters, so the channel is mapped once by
# channel.mk and its netlist is joined to the top here
export SYNTH_BLACKBOXES       = ilo_channel
export ILO_CHANNEL_PARAMS     = NUM_SID 4 RD_ENTRIES 96 WR_ENTRIES 48 ROB_SLOTS 128 ADDR_W 31
export SYNTH_CANONICALIZE_TCL = $(ILO_ROOT)/syn/canonicalize.tcl

# Synthesis
# The units are kept as modules by canonicalize.tcl and the rest is
# flattened into them. On ilo_axi_rd alone, abc_area.script with -noabc took
# three quarters of the CPU time of abc_speed.script and gave 300 ps more
# register-to-register slack, and keeping every module cost 500 ps.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   = --unroll-limit=1000000
export SYNTH_ARGS        ?= -noabc
export SYNTH_HIERARCHICAL = 0
export ABC_AREA           = 1
export ADDER_MAP_FILE     =

# Register-file macros behind ilo_ram_tiled
FAKEREGFILES = fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach m,$(FAKEREGFILES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FAKEREGFILES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

export NUM_CORES ?= $(shell nproc)
export TMPDIR     = /tmp
