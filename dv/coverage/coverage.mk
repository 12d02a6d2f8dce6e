# Line, branch and cover-property coverage over the counts of make test

VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_MINIMUM := 90

.PHONY: coverage coverage-clear

# Counts of an earlier run are removed before any test of this one starts, so
# a test that leaves none is reported missing rather than counted stale.
coverage-clear:
	@rm -f $(ABS_BUILD)/unit/*/coverage.dat $(ABS_BUILD)/top/*/coverage_*.dat

$(UNIT_RESULTS) $(TOP_RESULTS): | coverage-clear

# make coverage only merges. Given with test, it waits for the tests.
ifneq ($(filter test test-unit test-top,$(MAKECMDGOALS)),)
coverage: | $(filter test test-unit test-top,$(MAKECMDGOALS))
endif

# partition_selftest checks the testbench's partition model against its
# scalar reference and runs no RTL, so it leaves no counts.
COVERAGE_TOPS := $(filter-out partition_selftest,$(TOP_TESTS))

coverage:
	$(PYTHON) $(ROOT)/dv/coverage/report.py --root $(ABS_ROOT) --build $(ABS_BUILD) \
	  --units "$(UNIT_NAMES)" --tops "$(COVERAGE_TOPS)" --shipped $(TOP_F) \
	  --exclusions dv/coverage/exclusions.txt --covers 'rtl/check/uvl_cover_*.sv' \
	  --minimum $(COVERAGE_MINIMUM) --tool $(VERILATOR_COVERAGE)
