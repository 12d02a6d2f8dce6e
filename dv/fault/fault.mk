# Fault coverage of the reference partition under the block's own patterns
#
# Included by the top Makefile. make fault-coverage runs the whole flow outside
# CI; make test runs the flow's self-test on small netlists.

ROOT ?= .
BUILD ?= build
PYTHON ?= python3
YOSYS ?= yosys
TEST_TIMEOUT ?= 600
ABS_ROOT ?= $(abspath $(ROOT))
ABS_BUILD ?= $(abspath $(BUILD))
RESULTS ?= $(ABS_BUILD)/results
KYUPY_VERSION ?= 0.0.5
PYSAT_VERSION ?= 1.8.dev30

FAULT_CXX ?= g++
FAULT_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
FAULT_BUILD := $(ABS_BUILD)/fault
FAULT_DUMPER := $(FAULT_BUILD)/fault_patterns
FAULT_SAMPLE ?= 0
# Extra options of fault.py, for example --chain-order sequential
FAULT_ARGS ?=
# FAULT_TP=0 measures the partition with its test points tied off, as the reference
FAULT_TP ?= 1
# FAULT_TOPUP=0 keeps interval 15 pseudo-random, as in release 1.2
FAULT_TOPUP ?= 1
TESTABILITY_ARGS ?=

FAULT_TP_NETLIST := $(FAULT_BUILD)/uvl_rp_top.v
FAULT_REF_NETLIST := $(FAULT_BUILD)/reference/uvl_rp_top.v
ifeq ($(FAULT_TP),0)
FAULT_NETLIST := $(FAULT_REF_NETLIST)
FAULT_WORK := $(FAULT_BUILD)/reference
else
FAULT_NETLIST := $(FAULT_TP_NETLIST)
FAULT_WORK := $(FAULT_BUILD)
endif
ifeq ($(FAULT_TOPUP),0)
FAULT_WORK := $(FAULT_WORK)/no-topup
endif
REFPART_SOURCES := $(ABS_ROOT)/dv/fault/synth.tcl $(ABS_ROOT)/dv/refpart/uvl_rp.f $(wildcard $(ABS_ROOT)/dv/refpart/*.sv)

MODEL_RESULTS += $(RESULTS)/model/fault_selftest

.PHONY: fault-coverage fault-deps fault-netlist fault-testability

$(FAULT_DUMPER): $(ABS_ROOT)/dv/fault/fault_patterns.cpp $(ABS_ROOT)/dv/model/uvl_datapath.cpp \
    $(ABS_ROOT)/dv/model/uvl_topup.cpp $(ABS_ROOT)/dv/model/uvl_model.h $(ABS_ROOT)/dv/model/uvl_tables.h $(ABS_ROOT)/dv/top/partition.h
	@mkdir -p $(@D)
	$(FAULT_CXX) $(FAULT_CXXFLAGS) -I$(ABS_ROOT)/dv/model -I$(ABS_ROOT)/dv/top $(filter %.cpp,$^) -o $@

$(FAULT_TP_NETLIST): $(REFPART_SOURCES)
	@mkdir -p $(@D)
	cd $(ABS_ROOT) && REFPART_F=dv/refpart/uvl_rp.f NETLIST=$@ \
	  $(YOSYS) -q -l $(@D)/yosys.log -c dv/fault/synth.tcl

$(FAULT_REF_NETLIST): $(REFPART_SOURCES)
	@mkdir -p $(@D)
	cd $(ABS_ROOT) && REFPART_F=dv/refpart/uvl_rp.f REFPART_TIE=1 NETLIST=$@ \
	  $(YOSYS) -q -l $(@D)/yosys.log -c dv/fault/synth.tcl

fault-netlist: $(FAULT_NETLIST)

# kyupy, python-sat and numba come from PyPI. A failed install is not fatal here, because
# the flow and its self-test then fail on the import and say so.
fault-deps:
	@$(PYTHON) -c 'import kyupy' > /dev/null 2>&1 || \
	  $(PYTHON) -m pip install --quiet kyupy==$(KYUPY_VERSION) || \
	  echo "kyupy $(KYUPY_VERSION) could not be installed"
	@$(PYTHON) -c 'import pysat' > /dev/null 2>&1 || \
	  $(PYTHON) -m pip install --quiet python-sat==$(PYSAT_VERSION) || \
	  echo "python-sat $(PYSAT_VERSION) could not be installed"
	@$(PYTHON) -c 'import numba' > /dev/null 2>&1 || \
	  $(PYTHON) -m pip install --quiet numba || \
	  echo "numba could not be installed"

fault-coverage: fault-deps $(FAULT_DUMPER) $(FAULT_NETLIST)
	@mkdir -p $(FAULT_WORK)
	cd $(ABS_ROOT) && $(PYTHON) dv/fault/fault.py --netlist $(FAULT_NETLIST) --dumper $(FAULT_DUMPER) \
	  --work $(FAULT_WORK) --sample $(FAULT_SAMPLE) $(if $(filter 0,$(FAULT_TOPUP)),--no-topup) $(FAULT_ARGS) 2>&1 | grep --line-buffered -v 'Cuda unavailable' | tee $(FAULT_WORK)/coverage.log

# Signal probabilities, observabilities and held storage of the netlist; it only reads and reports
fault-testability: fault-deps $(FAULT_NETLIST)
	@mkdir -p $(FAULT_WORK)
	cd $(ABS_ROOT) && $(PYTHON) dv/fault/testability.py --netlist $(FAULT_NETLIST) --work $(FAULT_WORK) \
	  $(TESTABILITY_ARGS) 2>&1 | grep --line-buffered -v 'Cuda unavailable'

# Result file holds pass, fail, timeout or no-build
$(RESULTS)/model/fault_selftest: fault-deps FORCE
	@mkdir -p $(@D) $(FAULT_BUILD)
	@rm -f $@
	@log=$(FAULT_BUILD)/fault_selftest.log; \
	if ! $(MAKE) --no-print-directory -f $(ABS_ROOT)/dv/fault/fault.mk ROOT=$(ABS_ROOT) BUILD=$(ABS_BUILD) \
	    $(FAULT_DUMPER) > $(FAULT_BUILD)/fault_selftest.build.log 2>&1; then \
	  echo no-build > $@; \
	else \
	  rc=0; (cd $(ABS_ROOT) && timeout $(TEST_TIMEOUT) $(PYTHON) dv/fault/fault_selftest.py \
	    --dumper $(FAULT_DUMPER) --work $(FAULT_BUILD)) > $$log 2>&1 || rc=$$?; \
	  last=$$(tail -n 1 $$log); \
	  if [ $$rc -eq 124 ]; then echo timeout > $@; \
	  elif [ $$rc -eq 0 ] && [[ "$$last" =~ ^[0-9]+\ passed,\ 0\ failed$$ ]]; then echo pass > $@; \
	  else echo fail > $@; fi; \
	fi; \
	echo "model/fault_selftest: $$(cat $@) (log in $$log)"

FORCE:
