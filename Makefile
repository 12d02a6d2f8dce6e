# Uvarovite-LBIST build, lint and test targets

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

# Tools
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3

# Design and build
ROOT ?= .
BUILD ?= build
TOP ?= uvl_top
TOP_F ?= rtl/uvl_top.f
CHECK_F ?= rtl/uvl_check.f
SEED ?= 1
VL_JOBS ?= 2
TEST_TIMEOUT ?= 600
# One mutant per core, because a mutant spends most of its time in Verilator
# and in its test, which use one core each
MUTANT_JOBS ?= $(shell nproc)

ABS_ROOT := $(abspath $(ROOT))
ABS_BUILD := $(abspath $(BUILD))
RESULTS := $(ABS_BUILD)/results

# Verilator flags shared by every simulation build
# Random initial state comes from --x-initial unique and the seed plusargs.
# Every test writes line, branch and cover-property counts for make coverage.
# scope.vlt leaves the testbenches and assertion checkers uncounted.
VL_COVERAGE_FLAGS ?= --coverage-line --coverage-user $(ABS_ROOT)/dv/coverage/scope.vlt
VL_SIM_FLAGS := --timing --assert -Wno-fatal --x-assign unique --x-initial unique -j $(VL_JOBS) \
                $(VL_COVERAGE_FLAGS)
VL_RUN_ARGS := +verilator+quiet +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

# Check goals given together run in the order given, each in parallel inside
ordered_goals := $(filter lint elab test test-unit test-top test-model mutants format-check,$(MAKECMDGOALS))
$(foreach index,$(wordlist 2,$(words $(ordered_goals)),$(shell seq 1 $(words $(ordered_goals)))), \
  $(eval $(word $(index),$(ordered_goals)): | $(word $(shell expr $(index) - 1),$(ordered_goals))))

.PHONY: help lint elab test test-unit test-top test-model format format-check mutants clean FORCE

help:
	@echo "targets: lint elab test test-unit test-top test-model tables format format-check mutants synth clean"

# Lint
lint:
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt -f $(TOP_F) -f $(CHECK_F) --top-module $(TOP)
	$(SLANG) --quiet -f $(TOP_F) -f $(CHECK_F) --top $(TOP)

# Structural elaboration
# slang names variables that are never assigned and nets that are never driven
# before Yosys runs, because Yosys sees the first kind as driven by x.
elab:
	@mkdir -p $(BUILD)/elab
	$(SLANG) --quiet -Wunassigned-variable -Wundriven-net -Werror=unassigned-variable \
	  -Werror=undriven-net -f $(TOP_F) --top $(TOP)
	TOP_F=$(TOP_F) TOP=$(TOP) BUILD=$(BUILD)/elab $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@echo "elab: no unintended latch, loop, undriven or multiply driven net in $(TOP)"

# Formatting
SV_FILES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' 2>/dev/null | sort)

format:
	$(VERIBLE_FORMAT) --flagfile=.verible-format --inplace $(SV_FILES)

format-check:
	@status=0; for file in $(SV_FILES); do \
	  $(VERIBLE_FORMAT) --flagfile=.verible-format --verify $$file > /dev/null 2>&1 || \
	    { echo "needs formatting: $$file"; status=1; }; \
	done; exit $$status

# Unit tests
# A unit test is a folder dv/unit/NAME with files.f and tb_NAME.sv, plus main.cpp
# when it is driven from C++. It passes when it exits 0 and its last line, not
# counting the simulator's own "- " lines, is PASS.
UNIT_NAMES := $(sort $(notdir $(patsubst %/,%,$(wildcard $(ROOT)/dv/unit/*/))))
UNIT_RESULTS := $(UNIT_NAMES:%=$(RESULTS)/unit/%)

# Unit testbenches spend most of their time in the C++ compile and little in
# the run, so they compile at -O0. ccache, where installed, serves the files
# that a mutant leaves unchanged, so the cache is shared through the
# environment by every copy of the tree.
# Each generated C++ file compiles on its own (--output-groups 0), because
# Verilator otherwise joins them into one file per build job and a one-line
# mutant then misses the cache for half the model.
# OPT_SLOW keeps its empty default, which is also -O0. Set to -O0 it would make
# the fast and slow precompiled headers one ccache entry, and the next build
# would get one header's file under the other's name and miss on every object.
CCACHE := $(shell command -v ccache 2> /dev/null)
VL_UNIT_FLAGS ?= --output-groups 0 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
  $(if $(CCACHE),-MAKEFLAGS OBJCACHE=ccache)
export CCACHE_DIR ?= $(ABS_BUILD)/ccache
export CCACHE_BASEDIR ?= $(ABS_ROOT)
export CCACHE_NOHASHDIR ?= 1

# $(1) is the unit, $(2) its build folder and $(3) extra Verilator flags
define unit_build
cd $(ABS_ROOT) && tb=dv/unit/$(1)/tb_$(1).sv && \
  if grep -q "tb_$(1)\.sv" dv/unit/$(1)/files.f; then tb=; fi && \
  if [ -f dv/unit/$(1)/main.cpp ]; then \
    $(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) $(VL_UNIT_FLAGS) $(3) --top-module tb_$(1) \
      --Mdir $(2)/obj -o $(2)/Vtb_$(1) \
      -f dv/unit/$(1)/files.f $$tb $(ABS_ROOT)/dv/unit/$(1)/main.cpp; \
  else \
    $(VERILATOR) --binary $(VL_SIM_FLAGS) $(VL_UNIT_FLAGS) $(3) --top-module tb_$(1) \
      --Mdir $(2)/obj -o $(2)/Vtb_$(1) \
      -f dv/unit/$(1)/files.f $$tb; \
  fi
endef

# Result files hold pass, fail, timeout or no-build.
# $(1) is the unit, $(2) its build folder and $(3) extra Verilator flags
define unit_result
@mkdir -p $(@D) $(2)
@rm -f $@
@log=$(2); \
if [ ! -f $(ROOT)/dv/unit/$(1)/files.f ]; then \
  echo "missing dv/unit/$(1)/files.f" > $$log/build.log; echo no-build > $@; \
elif ! ( $(call unit_build,$(1),$(2),$(3)) ) > $$log/build.log 2>&1; then \
  echo no-build > $@; \
else \
  rc=0; (cd $$log && timeout $(TEST_TIMEOUT) ./Vtb_$(1) $(VL_RUN_ARGS)) > $$log/run.log 2>&1 || rc=$$?; \
  $(call sim_verdict,$$log/run.log); \
fi; \
echo "$(patsubst $(RESULTS)/%,%,$@): $$(cat $@) (logs in $$log)"
endef

# The result of a simulation whose exit code is in the shell variable rc and
# whose output is in the log $(1): timeout on exit 124, pass on exit 0 with
# PASS as the last line that is neither blank nor a Verilator statistics line
# ("- ..."), fail otherwise.
define sim_verdict
last=$$(grep -v -e '^[[:space:]]*$$' -e '^- ' $(1) | tail -n 1 || true); \
if [ $$rc -eq 124 ]; then echo timeout > $@; \
elif [ $$rc -eq 0 ] && [ "$$last" = PASS ]; then echo pass > $@; \
else echo fail > $@; fi
endef

$(RESULTS)/unit/%: FORCE
	$(call unit_result,$*,$(ABS_BUILD)/unit/$*)

# One case of a unit testbench, as make mutants names it (unit/NAME:CASE in
# the mutant table). The testbench's TestCase parameter keeps that case alone.
$(RESULTS)/unit-case/%: FORCE
	$(call unit_result,$(*D),$(ABS_BUILD)/unit-case/$(*D)-$(*F),-GTestCase='"$(*F)"')

# Top-level tests
# dv/top/top.mk sets TOP_TESTS, TOP_BIN and a rule that builds TOP_BIN, and may
# set TOP_ARGS_<test>. Each test runs TOP_BIN with its arguments. It may also
# set TOP_CONFIG_RESULTS, results of other parameter values with their own
# build and rules.
TOP_TESTS :=
TOP_CONFIG_RESULTS :=
TOP_MK_MISSING :=
ifneq ($(wildcard $(ROOT)/dv/top/.),)
ifneq ($(wildcard $(ROOT)/dv/top/top.mk),)
include $(ROOT)/dv/top/top.mk
else
TOP_MK_MISSING := 1
endif
endif
TOP_RESULTS := $(TOP_TESTS:%=$(RESULTS)/top/%)
ifneq ($(TOP_MK_MISSING),)
TOP_RESULTS += $(RESULTS)/top/top.mk
endif

$(RESULTS)/top/top.mk: FORCE
	@mkdir -p $(@D)
	@echo "dv/top exists but dv/top/top.mk is missing"
	@echo fail > $@

$(RESULTS)/top-build: FORCE
	@mkdir -p $(@D) $(ABS_BUILD)/top
	@if $(MAKE) --no-print-directory $(TOP_BIN) > $(ABS_BUILD)/top/build.log 2>&1; then \
	  echo pass > $@; else echo no-build > $@; fi

# A top-level test whose build result is the first prerequisite. $(1) is its
# log folder, $(2) the simulator and $(3) its arguments.
define top_result
@mkdir -p $(@D) $(1)
@rm -f $@
@log=$(1); \
if [ "$$(cat $<)" != pass ]; then echo no-build > $@; \
else \
  rc=0; (cd $$log && timeout $(TEST_TIMEOUT) $(2) $(3)) > $$log/run.log 2>&1 || rc=$$?; \
  $(call sim_verdict,$$log/run.log); \
fi; \
echo "$(patsubst $(RESULTS)/%,%,$@): $$(cat $@) (logs in $$log)"
endef

$(RESULTS)/top/%: $(RESULTS)/top-build FORCE
	$(call top_result,$(ABS_BUILD)/top/$*,$(abspath $(TOP_BIN)),$(if $(TOP_ARGS_$*),$(TOP_ARGS_$*),+test=$* +seed=$(SEED)))

# Python model checks
MODEL_NAMES := $(sort $(basename $(notdir $(wildcard $(ROOT)/dv/model/*.py))))
MODEL_RESULTS := $(MODEL_NAMES:%=$(RESULTS)/model/%)
EXTRA_RESULTS :=
include $(ROOT)/dv/model/model.mk
include $(ROOT)/dv/fault/fault.mk
include $(wildcard $(ROOT)/dv/selffault/selffault.mk $(ROOT)/dv/coverage/coverage.mk \
  $(ROOT)/dv/formal/formal.mk $(ROOT)/syn/pnr.mk)

$(RESULTS)/model/%: FORCE
	@mkdir -p $(@D) $(ABS_BUILD)/model
	@rm -f $@
	@log=$(ABS_BUILD)/model/$*.log; rc=0; \
	(cd $(ABS_ROOT) && timeout $(TEST_TIMEOUT) $(PYTHON) dv/model/$*.py) > $$log 2>&1 || rc=$$?; \
	if [ $$rc -eq 124 ]; then echo timeout > $@; \
	elif [ $$rc -eq 0 ]; then echo pass > $@; else echo fail > $@; fi; \
	echo "model/$*: $$(cat $@) (log in $$log)"

# Summary
# Known failures are listed in dv/known_failures.txt as "name # reason".
define summarize
@known=$$(if [ -f $(ROOT)/dv/known_failures.txt ]; then \
  awk '/^[[:space:]]*(#|$$)/ {next} !/#[[:space:]]*[^[:space:]]/ {print "BAD:" $$0; next} {print $$1}' \
  $(ROOT)/dv/known_failures.txt; fi); \
if grep -q '^BAD:' <<< "$$known"; then \
  echo "dv/known_failures.txt has an entry without a reason:"; grep '^BAD:' <<< "$$known"; exit 1; fi; \
pass=0; fail=0; \
for result in $(1); do \
  name=$${result#$(RESULTS)/}; \
  status=$$(cat $$result 2>/dev/null || echo missing); \
  if [ "$$status" = pass ]; then \
    pass=$$((pass + 1)); \
    if grep -qx "$$name" <<< "$$known"; then echo "known failure now passes: $$name"; fi; \
  elif grep -qx "$$name" <<< "$$known"; then \
    echo "known failure: $$name ($$status)"; \
  else \
    echo "FAILED: $$name ($$status)"; fail=$$((fail + 1)); \
  fi; \
done; \
echo "$$pass passed, $$fail failed"; \
[ $$fail -eq 0 ]
endef

ALL_RESULTS := $(UNIT_RESULTS) $(TOP_RESULTS) $(TOP_CONFIG_RESULTS) $(MODEL_RESULTS) $(EXTRA_RESULTS)

# Start order under make -j: the harness builds and the guard bench, then the
# second top-level build, the self-fault lists, the slowest unit benches and
# the top-level lines longest first, then the rest in list order, and the
# second build's tests last. .WAIT holds the runs until the builds are done,
# because make puts a job whose build is still running behind all others.
# The second build starts after the first, so that ccache serves it the
# objects that do not depend on the parameters.
TEST_BUILDS := $(if $(TOP_BIN),$(RESULTS)/top-build) \
  $(if $(filter $(RESULTS)/selffault/%,$(EXTRA_RESULTS)),$(RESULTS)/selffault-build) \
  $(filter $(RESULTS)/unit/guard,$(UNIT_RESULTS))
UNIT_SLOW_NAMES := store tap access
TEST_ORDER := $(TEST_BUILDS) .WAIT $(if $(TOP_CONFIG_RESULTS),$(RESULTS)/top-config-build) \
  $(EXTRA_RESULTS) \
  $(foreach name,$(UNIT_SLOW_NAMES),$(filter $(RESULTS)/unit/$(name),$(UNIT_RESULTS))) \
  $(foreach name,$(TOP_SLOW_TESTS),$(filter $(RESULTS)/top/$(name),$(TOP_RESULTS))) \
  $(MODEL_RESULTS) $(TOP_RESULTS) $(UNIT_RESULTS) $(TOP_CONFIG_RESULTS)

test: $(TEST_ORDER)
	$(call summarize,$(ALL_RESULTS))

test-unit: $(UNIT_RESULTS)
	$(call summarize,$(UNIT_RESULTS))

test-top: $(TOP_RESULTS) $(TOP_CONFIG_RESULTS)
	$(call summarize,$(TOP_RESULTS) $(TOP_CONFIG_RESULTS))

test-model: $(MODEL_RESULTS)
	$(call summarize,$(MODEL_RESULTS))

$(UNIT_NAMES:%=unit-%): unit-%: $(RESULTS)/unit/%
	@[ "$$(cat $<)" = pass ]

# Mutants
# Deliberate one-line faults on copies of rtl/, listed in dv/mutants/table.tsv.
mutants:
	MAKE="$(MAKE)" BUILD=$(BUILD) MUTANT_JOBS=$(MUTANT_JOBS) SEED=$(SEED) scripts/mutant_run.sh dv/mutants/table.tsv

clean:
	rm -rf $(BUILD)

FORCE:

# Synthesis and slow-corner timing on the OpenROAD flow, outside CI
SYNTH_CORES ?= 4
# The flow's own makefile is not safe under -j or -k, so it gets none of our
# make flags.
FLOW_MAKE = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -C $(ABS_BUILD)/synth \
  -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ABS_ROOT)/syn/config.mk NUM_CORES=$(SYNTH_CORES)

.PHONY: synth
synth:
	@[ -n "$(FLOW_HOME)" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/synth
	$(FLOW_MAKE) floorplan
	$(FLOW_MAKE) run RUN_SCRIPT=$(ABS_ROOT)/syn/sta.tcl RUN_LOG_NAME_STEM=sta
