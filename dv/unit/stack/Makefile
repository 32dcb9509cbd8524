# Stack model self-test: make -C dv/unit/stack [BUILD=dir] [SEED=n]

REPO  ?= $(abspath ../../..)
BUILD ?= $(REPO)/build/unit/stack
SEED  ?= 1
JOBS  ?= 2

SOURCES := $(REPO)/rtl/pkg/ilo_pkg.sv $(REPO)/dv/tb/ilo_stack_pkg.sv \
           $(REPO)/dv/tb/ilo_stack_model.sv $(REPO)/dv/unit/stack/ilo_stack_tb.sv

.PHONY: test build clean

# The expected violations are printed with $error, so the error limit is raised
test: build
	$(BUILD)/ilo_stack_tb +STACK_SEED=$(SEED) +verilator+error+limit+10000 > $(BUILD)/run.log 2>&1; \
	  status=$$?; grep -v -e "%Error" -e "Verilog \$$stop" $(BUILD)/run.log | tail -n 40; \
	  grep -q "^ilo_stack_tb: [0-9]* passed, 0 failed$$" $(BUILD)/run.log && exit $$status; exit 1

build: $(BUILD)/ilo_stack_tb

$(BUILD)/ilo_stack_tb: $(SOURCES)
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -j $(JOBS) --top-module ilo_stack_tb \
	  --Mdir $(BUILD) -o ilo_stack_tb $(SOURCES) > $(BUILD)/verilator.log 2>&1 || \
	  (cat $(BUILD)/verilator.log; exit 1)

clean:
	rm -rf $(BUILD)
