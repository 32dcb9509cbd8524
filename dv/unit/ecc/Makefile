# ECC and data path unit testbenches: make -C dv/unit/ecc (BUILD=<dir> to build elsewhere)

ROOT    := $(abspath ../../..)
BUILD   ?= $(ROOT)/build/unit_ecc
VECTORS ?= $(ROOT)/dv/tests/cases/rs_vectors.txt
SEED    ?= 1
JOBS    ?= 2

RTL := $(ROOT)/rtl/pkg/ilo_pkg.sv \
       $(ROOT)/rtl/ecc/ilo_gf_table_pkg.sv \
       $(ROOT)/rtl/ecc/ilo_gf_pkg.sv \
       $(ROOT)/rtl/ecc/ilo_rs_syndrome.sv \
       $(ROOT)/rtl/ecc/ilo_rs_enc.sv \
       $(ROOT)/rtl/ecc/ilo_rs_correct.sv \
       $(ROOT)/rtl/ecc/ilo_rs_dec.sv
DATA_RTL := $(ROOT)/rtl/prim/ilo_ram_1r1w.sv \
            $(ROOT)/rtl/data/ilo_dead_pin.sv \
            $(ROOT)/rtl/data/ilo_wr_data.sv \
            $(ROOT)/rtl/data/ilo_rd_return.sv

VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-UNUSEDPARAM \
          -j $(JOBS) -I$(ROOT)/rtl/prim $(COVERAGE)

DEC_SIM  := $(BUILD)/dec/Vilo_rs_dec_tb
DATA_SIM := $(BUILD)/data/Vilo_datapath_tb

.PHONY: all run run-dec run-data build vectors tables clean

all: run

run: run-dec run-data

build: $(DEC_SIM) $(DATA_SIM)

$(DEC_SIM): $(RTL) ilo_rs_dec_tb.sv
	@mkdir -p $(BUILD)/dec
	verilator $(VFLAGS) --top-module ilo_rs_dec_tb --Mdir $(BUILD)/dec -o Vilo_rs_dec_tb \
	  $(RTL) ilo_rs_dec_tb.sv

$(DATA_SIM): $(RTL) $(DATA_RTL) ilo_datapath_tb.sv
	@mkdir -p $(BUILD)/data
	verilator $(VFLAGS) --top-module ilo_datapath_tb --Mdir $(BUILD)/data -o Vilo_datapath_tb \
	  $(RTL) $(DATA_RTL) ilo_datapath_tb.sv

run-dec: $(DEC_SIM)
	$(DEC_SIM) +VECTORS=$(VECTORS) +SEED=$(SEED) +verilator+coverage+file+$(BUILD)/dec/coverage.dat

run-data: $(DATA_SIM)
	$(DATA_SIM) +SEED=$(SEED) +verilator+coverage+file+$(BUILD)/data/coverage.dat

# Regenerating needs the galois Python package
vectors:
	cd $(ROOT) && python3 dv/ecc/gen_rs_vectors.py -o $(VECTORS)

tables:
	cd $(ROOT) && python3 dv/ecc/gen_gf_tables.py

clean:
	rm -rf $(BUILD)
