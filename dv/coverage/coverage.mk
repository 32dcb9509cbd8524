# Coverage of the shipped RTL, included by the Makefile after dv/tests.mk

COV_DIR        := $(abspath $(BUILD))/coverage
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_MINIMUM    := 90
COV_FLAGS      := --coverage-line --coverage-user

# A run that fails writes no data. The known failures are left out here and
# their cover points are marked known in the exclusion list.
COV_TB_DATA    := $(foreach t,$(filter-out $(TB_KNOWN_FAIL),$(TB_TESTS)),$(TB_BUILD)/run/$(subst :,.,$(t)).dat)

# The register, scrubber, sequencer, ECC and issue unit testbenches get
# builds of their own with the counters. The front-end and scheduler unit
# builds are left out, because the top-level runs reach the same units. The
# issue runs are many, so their files are taken as found, and a failing run
# fails coverage-units instead.
COV_UNIT_DATA  = $(addprefix $(COV_DIR)/unit/,regs/large/coverage.dat regs/small/coverage.dat \
                   regs/scrub/coverage.dat seq/large/coverage.dat seq/small/coverage.dat \
                   ecc/dec/coverage.dat ecc/data/coverage.dat) \
                 $(wildcard $(COV_DIR)/unit/issue/*.dat)

.PHONY: coverage coverage-report coverage-units

# The same runs as make test, so make test coverage runs each test once
coverage: $(TB_RESULTS) coverage-units
	$(MAKE) --no-print-directory coverage-report

# One unit build at a time, each with its own two compile jobs
coverage-units:
	$(MAKE) -j1 -C dv/unit/regs test BUILD=$(COV_DIR)/unit/regs COVERAGE="$(COV_FLAGS)"
	$(MAKE) -j1 -C dv/unit/seq test BUILD=$(COV_DIR)/unit/seq COVERAGE="$(COV_FLAGS)"
	$(MAKE) -j1 -C dv/unit/ecc run BUILD=$(COV_DIR)/unit/ecc COVERAGE="$(COV_FLAGS)"
	rm -f $(COV_DIR)/unit/issue/*.dat
	$(MAKE) -j1 -C dv/unit/issue test BUILD=$(COV_DIR)/unit/issue COVERAGE="$(COV_FLAGS)"

coverage-report:
	python3 dv/coverage/cover.py --filelist $(RTL_F) --exclusions $(COV_EXCLUSIONS) --out $(COV_DIR) \
	  --minimum $(COV_MINIMUM) $(COV_TB_DATA) $(COV_UNIT_DATA)
