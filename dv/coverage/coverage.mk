# Code coverage of the RTL and the cover points of the test plan

# The unit and top-level test builds are the coverage builds. COVERAGE_BUILD=0
# builds them plain, and COVERAGE_DATA=0 sends the data of every run to
# /dev/null, as the mutant runs do.
COVERAGE_BUILD ?= 1
COVERAGE_DATA ?= 1
COVERAGE_THRESHOLD ?= 90
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_VLT := dv/coverage/rtm_coverage.vlt

# Verilator options of the unit builds and of the top-level builds, which add
# the covergroups of the test plan
COVERAGE_UNIT_FLAGS = $(if $(filter 1,$(COVERAGE_BUILD)),--coverage-line $(COVERAGE_VLT))
COVERAGE_TOP_FLAGS = $(if $(filter 1,$(COVERAGE_BUILD)),--coverage-line --coverage-user \
  +define+RTM_COVERAGE $(COVERAGE_VLT))
COVERAGE_TOP_SRCS := dv/coverage/rtm_coverage_dpi.cpp

# Data file of a run, empty when the run writes none. A run of selected cases
# (second argument not empty) writes no data, so that it never replaces the
# data of a full run, and its recipe removes nothing.
coverage_path = $(if $(and $(filter 1,$(COVERAGE_DATA)),$(if $(strip $(2)),,1)),$(1))
coverage_file = +verilator+coverage+file+$(or $(call coverage_path,$(1),$(2)),/dev/null)

# Data of every top-level run; the unit fragments add their own
COVERAGE_FILES += $(addprefix $(TOP_DIR)/,$(addsuffix .dat,$(TOP_RUNS)))

# The tests that write the data. make ci runs them as targets of their own
# and calls this target with COVERAGE_TESTS empty.
COVERAGE_TESTS ?= test-top $(filter test-%,$(UNIT_TESTS))

.PHONY: coverage

coverage: $(COVERAGE_TESTS)
	@mkdir -p $(COVERAGE_DIR)
	$(PYTHON) scripts/coverage.py --merged $(COVERAGE_DIR)/merged.dat \
	  --exclusions $(COVERAGE_EXCLUSIONS) --unhit $(COVERAGE_DIR)/unhit.txt \
	  --threshold $(COVERAGE_THRESHOLD) $(sort $(COVERAGE_FILES))
