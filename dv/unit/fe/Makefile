# Front-end unit test: make -C dv/unit/fe [BUILD_DIR=...] [SEED=n]
ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/unit/fe
SEED      ?= 1
BURSTS    ?= 300
JOBS      ?= 2

SRCS = $(ROOT)/rtl/pkg/ilo_pkg.sv \
       $(ROOT)/rtl/prim/ilo_fifo.sv \
       $(ROOT)/rtl/prim/ilo_ram_1r1w.sv \
       $(ROOT)/rtl/fe/ilo_addr_map.sv \
       $(ROOT)/rtl/fe/ilo_enq.sv \
       $(ROOT)/rtl/fe/ilo_axi_wr.sv \
       $(ROOT)/rtl/fe/ilo_rob.sv \
       $(ROOT)/rtl/fe/ilo_axi_rd.sv \
       ilo_fe_tb.sv

VFLAGS = --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
         -I$(ROOT)/rtl/prim --top-module ilo_fe_tb

SMALL = -GNUM_SID=1 -GROB_SLOTS=32 -GADDR_W=29

.PHONY: test large small clean

test: large small

$(BUILD_DIR)/large/Vilo_fe_tb: $(SRCS)
	mkdir -p $(BUILD_DIR)
	verilator $(VFLAGS) -Mdir $(BUILD_DIR)/large $(SRCS)

$(BUILD_DIR)/small/Vilo_fe_tb: $(SRCS)
	mkdir -p $(BUILD_DIR)
	verilator $(VFLAGS) $(SMALL) -Mdir $(BUILD_DIR)/small $(SRCS)

large: $(BUILD_DIR)/large/Vilo_fe_tb
	$< +SEED=$(SEED) +BURSTS=$(BURSTS) | tee $(BUILD_DIR)/large.log
	grep -q '^PASS' $(BUILD_DIR)/large.log

small: $(BUILD_DIR)/small/Vilo_fe_tb
	$< +SEED=$(SEED) +BURSTS=$(BURSTS) | tee $(BUILD_DIR)/small.log
	grep -q '^PASS' $(BUILD_DIR)/small.log

clean:
	rm -rf $(BUILD_DIR)
