# Reference model: self-test and galois check
#
# Included by the top Makefile after MODEL_RESULTS is set. Also runs alone:
#   make -f dv/model/model.mk model

ROOT ?= .
BUILD ?= build
PYTHON ?= python3
TEST_TIMEOUT ?= 600
ABS_ROOT ?= $(abspath $(ROOT))
ABS_BUILD ?= $(abspath $(BUILD))
RESULTS ?= $(ABS_BUILD)/results
GALOIS_VERSION ?= 0.4.11

MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
MODEL_BUILD := $(ABS_BUILD)/model
MODEL_INCLUDES := -I$(ABS_ROOT)/dv/model -I$(ABS_ROOT)/dv/top
MODEL_LIB_SOURCES := $(ABS_ROOT)/dv/model/uvl_model.cpp $(ABS_ROOT)/dv/model/uvl_datapath.cpp \
  $(ABS_ROOT)/dv/model/uvl_registers.cpp \
  $(ABS_ROOT)/dv/model/uvl_mfg.cpp $(ABS_ROOT)/dv/model/uvl_topup.cpp \
  $(ABS_ROOT)/dv/top/partition.cpp
MODEL_HEADERS := $(ABS_ROOT)/dv/model/uvl_model.h $(ABS_ROOT)/dv/model/uvl_tables.h $(ABS_ROOT)/dv/top/partition.h \
  $(ABS_ROOT)/dv/top/tester.h

MODEL_RESULTS += $(RESULTS)/model/model_selftest

.PHONY: model model-selftest model-galois model-deps tables tables-check table-figures

# Phase-shifter and compactor tables, drawn and proven by the generator
tables:
	cd $(ABS_ROOT) && $(PYTHON) scripts/gen_tables.py

tables-check:
	cd $(ABS_ROOT) && $(PYTHON) scripts/gen_tables.py --check

model: model-selftest model-galois

$(MODEL_BUILD)/model_selftest: $(ABS_ROOT)/dv/model/model_selftest.cpp $(MODEL_LIB_SOURCES) $(ABS_ROOT)/dv/top/tester.cpp \
  $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(MODEL_INCLUDES) $(filter %.cpp,$^) -o $@

$(MODEL_BUILD)/table_figures: $(ABS_ROOT)/dv/model/table_figures.cpp $(MODEL_LIB_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(MODEL_INCLUDES) $(filter %.cpp,$^) -o $@

$(MODEL_BUILD)/seq_dump: $(ABS_ROOT)/dv/model/seq_dump.cpp $(ABS_ROOT)/dv/model/uvl_datapath.cpp $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(MODEL_INCLUDES) $(filter %.cpp,$^) -o $@

# Result file holds pass, fail, timeout or no-build
$(RESULTS)/model/model_selftest: FORCE
	@mkdir -p $(@D) $(MODEL_BUILD)
	@rm -f $@
	@log=$(MODEL_BUILD)/model_selftest.log; \
	if ! $(MAKE) --no-print-directory -f $(ABS_ROOT)/dv/model/model.mk ROOT=$(ABS_ROOT) BUILD=$(ABS_BUILD) \
	    $(MODEL_BUILD)/model_selftest > $(MODEL_BUILD)/model_selftest.build.log 2>&1; then \
	  echo no-build > $@; \
	else \
	  rc=0; timeout $(TEST_TIMEOUT) $(MODEL_BUILD)/model_selftest > $$log 2>&1 || rc=$$?; \
	  last=$$(tail -n 1 $$log); \
	  if [ $$rc -eq 124 ]; then echo timeout > $@; \
	  elif [ $$rc -eq 0 ] && [[ "$$last" =~ ^[0-9]+\ passed,\ 0\ failed$$ ]]; then echo pass > $@; \
	  else echo fail > $@; fi; \
	fi; \
	echo "model/model_selftest: $$(cat $@) (log in $(MODEL_BUILD))"

# galois comes from PyPI. A failed install is not fatal here, because the
# check itself then fails on the import and says so.
model-deps:
	@$(PYTHON) -c 'import galois' 2>/dev/null || \
	  $(PYTHON) -m pip install --quiet galois==$(GALOIS_VERSION) || \
	  echo "galois $(GALOIS_VERSION) could not be installed"

$(RESULTS)/model/galois_check: model-deps
$(RESULTS)/model/galois_check: export UVL_BUILD := $(ABS_BUILD)

model-selftest: $(MODEL_BUILD)/model_selftest
	$(MODEL_BUILD)/model_selftest

model-galois: model-deps $(MODEL_BUILD)/seq_dump
	cd $(ABS_ROOT) && SEQ_DUMP=$(MODEL_BUILD)/seq_dump $(PYTHON) dv/model/galois_check.py

# Separation of the phase-shifter and compactor tables, and the share of random
# cubes that encode in manufacturing mode, over TABLE_FIGURE_RUNS runs of 64
# patterns at L = 200 for each care-bit count
TABLE_FIGURE_RUNS ?= 64

table-figures: $(MODEL_BUILD)/table_figures
	$(MODEL_BUILD)/table_figures $(TABLE_FIGURE_RUNS)

FORCE:
