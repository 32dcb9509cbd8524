# OpenROAD flow configuration of one unit of the small build (make pnr)

ILO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM    = asap7
export DESIGN_NAME = $(PNR_UNIT)
export WORK_HOME  ?= $(ILO_ROOT)/build/pnr

# Sources and small-build parameters of the unit
export VERILOG_FILES = $(addprefix $(ILO_ROOT)/,$(filter %.sv,$(shell cat $(ILO_ROOT)/rtl/ilo_hbmc.f))) \
                       $(ILO_ROOT)/rtl/prim/ilo_ram_tiled.sv
export VERILOG_INCLUDE_DIRS = $(ILO_ROOT)/rtl/prim
export VERILOG_DEFINES      = -D ILO_RAM_MACRO
export VERILOG_TOP_PARAMS   = $(PNR_PARAMS)
export SDC_FILE             = $(ILO_ROOT)/syn/pnr.sdc
export PNR_BUDGET_DIR      ?= $(WORK_HOME)/budgets

# Synthesis settings of make synth, with the unit flattened
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   = --unroll-limit=1000000
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 0
export ABC_AREA           = 1
export ADDER_MAP_FILE     =

# Register-file macros behind ilo_ram_tiled
FAKEREGFILES = fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach m,$(FAKEREGFILES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FAKEREGFILES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# Units have up to a few thousand ports on their edges, so the core is sized
# from the cell area at a low utilization, which also leaves room for the
# repair buffers and the routing of the wide data buses. Pins go one track
# apart, and a unit with more pins than its cells' outline can hold gets a
# lower utilization from pnr.mk.
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = $(or $(PNR_HALO),2 2)
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
export PRE_IO_PLACEMENT_TCL = $(ILO_ROOT)/syn/pnr_pins.tcl
export GDS_ALLOW_EMPTY  = fake.*

# Repair every violating endpoint, not the default share of them
export TNS_END_PERCENT  = 100
export SKIP_LAST_GASP   = 1

export NUM_CORES ?= $(shell nproc)
export TMPDIR     = /tmp
