# Self-fault campaign on the BIST's own gate netlists
#
# Included by the top Makefile after dv/top/top.mk. make self-fault runs the
# campaign outside CI; make test runs a few faults of known outcome.

ROOT ?= .
BUILD ?= build
PYTHON ?= python3
YOSYS ?= yosys
VERILATOR ?= verilator
TEST_TIMEOUT ?= 600
ABS_ROOT ?= $(abspath $(ROOT))
ABS_BUILD ?= $(abspath $(BUILD))
RESULTS ?= $(ABS_BUILD)/results
TOP_F ?= rtl/uvl_top.f
CHECK_F ?= rtl/uvl_check.f

SELFFAULT_BUILD := $(ABS_BUILD)/selffault
SELFFAULT_UNITS := uvl_seq uvl_prpg uvl_compact uvl_misr uvl_guard
SELFFAULT_JOBS ?= 3
SELFFAULT_SAMPLE ?= 4000
SELFFAULT_GUARD_SAMPLE ?= 600
SELFFAULT_SEED ?= 1
SELFFAULT_MINUTES ?= 0
SELFFAULT_SCREEN ?= 1
SELFFAULT_OPT ?= -O2
SELFFAULT_NAMED ?= dv/selffault/guard.tsv
SELFFAULT_PARAMS_uvl_seq := --parameter SCAN_EN_PART_STAGES=1

# Same harness sources and flags as the top build, with the unit's RTL, its
# checker and its bind taken out and the instrumented netlist put in.
# The harness's own objects are the same in every unit's build, so ccache,
# where installed, compiles them once.
SELFFAULT_CCACHE := $(shell command -v ccache 2> /dev/null)
SELFFAULT_VL_FLAGS := --cc --exe --build --top-module uvl_top $(SELFFAULT_OPT) --assert --vpi \
  --x-assign unique --x-initial unique -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS OPT_FAST=$(SELFFAULT_OPT) -MAKEFLAGS OPT_GLOBAL=$(SELFFAULT_OPT) \
  $(if $(SELFFAULT_CCACHE),-MAKEFLAGS OBJCACHE=ccache) \
  -CFLAGS "-std=c++17 -I$(ABS_ROOT)/dv/top -I$(ABS_ROOT)/dv/model"

.PHONY: self-fault self-fault-guard self-fault-build self-fault-netlists

define selffault_unit_rules
$(SELFFAULT_BUILD)/$(1)/netlist.json: $(ABS_ROOT)/dv/selffault/synth.tcl $(ABS_ROOT)/$(TOP_F) \
    $(wildcard $(ABS_ROOT)/rtl/*.sv)
	@mkdir -p $$(@D)
	cd $(ABS_ROOT) && UNIT=$(1) TOP_F=$(TOP_F) NETLIST=$$@ \
	  $(YOSYS) -q -l $(SELFFAULT_BUILD)/$(1)/yosys.log -c dv/selffault/synth.tcl

$(SELFFAULT_BUILD)/$(1)/$(1)_fault.sv: $(SELFFAULT_BUILD)/$(1)/netlist.json $(ABS_ROOT)/dv/selffault/instrument.py
	$(PYTHON) $(ABS_ROOT)/dv/selffault/instrument.py --json $$< --unit $(1) --clock clk \
	  --netlist $$@ --faults $(SELFFAULT_BUILD)/$(1)/faults.tsv --replay $(SELFFAULT_BUILD)/$(1)/replay.sv \
	  --reset-classes $(SELFFAULT_BUILD)/$(1)/reset-classes.txt $(SELFFAULT_PARAMS_$(1))

# The unit alone, driven by the inputs recorded in a fault-free run
$(SELFFAULT_BUILD)/$(1)/replay/Vuvl_selffault_replay: $(SELFFAULT_BUILD)/$(1)/$(1)_fault.sv \
    $(ABS_ROOT)/dv/selffault/replay.cpp
	cd $(ABS_ROOT) && $(VERILATOR) --cc --exe --build --top-module uvl_selffault_replay -O2 \
	  --x-assign unique --x-initial unique -j 2 -Wno-fatal -Wno-lint -Wno-style -CFLAGS "-O2 -std=c++17" \
	  --Mdir $(SELFFAULT_BUILD)/$(1)/replay -o $$@ $(SELFFAULT_BUILD)/$(1)/$(1)_fault.sv \
	  $(SELFFAULT_BUILD)/$(1)/replay.sv $(ABS_ROOT)/dv/selffault/replay.cpp \
	  > $(SELFFAULT_BUILD)/$(1)/replay.log 2>&1 || { tail -n 20 $(SELFFAULT_BUILD)/$(1)/replay.log; exit 1; }

# Every bind whose target is the unit or one of its submodules is left out,
# because it reads names that the netlist does not have. So is a bind into
# uvl_top when a checker reaches into the unit by a hierarchical name.
$(SELFFAULT_BUILD)/$(1)/files.f: $(SELFFAULT_BUILD)/$(1)/$(1)_fault.sv $(ABS_ROOT)/$(TOP_F) $(ABS_ROOT)/$(CHECK_F) \
    $(wildcard $(ABS_ROOT)/rtl/check/*.sv)
	cd $(ABS_ROOT) && grep -v -E '^rtl/$(1)(_[a-z_]+)?\.sv$$$$' $(TOP_F) > $$@.tmp
	echo $(SELFFAULT_BUILD)/$(1)/$(1)_fault.sv >> $$@.tmp
	cd $(ABS_ROOT) && targets='$(1)(_[a-z_]+)?'; \
	if grep -q -E '\bu_$(1:uvl_%=%)\.' $$$$(cat $(CHECK_F)); then targets="($$$$targets|uvl_top)"; fi; \
	for file in $$$$(cat $(CHECK_F)); do \
	  if grep -q -E '^[[:space:]]*bind ' $$$$file; then \
	    grep -v -E "^[[:space:]]*bind $$$$targets " $$$$file > $(SELFFAULT_BUILD)/$(1)/$$$$(basename $$$$file); \
	    echo $(SELFFAULT_BUILD)/$(1)/$$$$(basename $$$$file) >> $$@.tmp; \
	  else echo $$$$file >> $$@.tmp; fi; \
	done
	mv $$@.tmp $$@

$(SELFFAULT_BUILD)/$(1)/obj/Vuvl_top: $(SELFFAULT_BUILD)/$(1)/files.f $(TOP_CPP) \
    $(wildcard $(ABS_ROOT)/dv/top/*.h $(ABS_ROOT)/dv/model/*.h)
	cd $(ABS_ROOT) && $(VERILATOR) $(SELFFAULT_VL_FLAGS) --Mdir $(SELFFAULT_BUILD)/$(1)/obj -o $$@ \
	  $(ABS_ROOT)/dv/top/inject.vlt -f $(SELFFAULT_BUILD)/$(1)/files.f $(TOP_CPP) \
	  > $(SELFFAULT_BUILD)/$(1)/build.log 2>&1 || { tail -n 20 $(SELFFAULT_BUILD)/$(1)/build.log; exit 1; }
endef
$(foreach unit,$(SELFFAULT_UNITS),$(eval $(call selffault_unit_rules,$(unit))))

SELFFAULT_BINS := $(SELFFAULT_UNITS:%=$(SELFFAULT_BUILD)/%/obj/Vuvl_top) \
  $(SELFFAULT_UNITS:%=$(SELFFAULT_BUILD)/%/replay/Vuvl_selffault_replay)

self-fault-netlists: $(SELFFAULT_UNITS:%=$(SELFFAULT_BUILD)/%/files.f)

self-fault-build: $(SELFFAULT_BINS)

# A uniform sample of the same size from each unit. With
# SELFFAULT_MINUTES set, no batch starts after that time. The campaign's own
# status is kept past tee, so that its errors fail the target.
self-fault: $(SELFFAULT_BINS)
	cd $(ABS_ROOT) && { $(PYTHON) dv/selffault/campaign.py --build $(SELFFAULT_BUILD) \
	  --units uvl_seq uvl_prpg uvl_compact uvl_misr --guard uvl_guard --jobs $(SELFFAULT_JOBS) \
	  --sample $(SELFFAULT_SAMPLE) --guard-sample $(SELFFAULT_GUARD_SAMPLE) --seed $(SELFFAULT_SEED) \
	  --named $(SELFFAULT_NAMED) --minutes $(SELFFAULT_MINUTES) $(if $(filter 0,$(SELFFAULT_SCREEN)),--no-screen) \
	  2>&1; echo $$? > $(SELFFAULT_BUILD)/campaign.status; } | tee $(SELFFAULT_BUILD)/campaign.log; \
	exit $$(cat $(SELFFAULT_BUILD)/campaign.status)

# The guard's sample and named faults alone. The other units' fault lists are
# read, because their samples are drawn first and so decide the guard's.
self-fault-guard: $(SELFFAULT_BUILD)/uvl_guard/obj/Vuvl_top \
    $(SELFFAULT_UNITS:%=$(SELFFAULT_BUILD)/%/files.f)
	cd $(ABS_ROOT) && { $(PYTHON) dv/selffault/campaign.py --build $(SELFFAULT_BUILD) \
	  --units uvl_seq uvl_prpg uvl_compact uvl_misr --guard uvl_guard --guard-only --jobs $(SELFFAULT_JOBS) \
	  --sample $(SELFFAULT_SAMPLE) --guard-sample $(SELFFAULT_GUARD_SAMPLE) --seed $(SELFFAULT_SEED) \
	  --named $(SELFFAULT_NAMED) --minutes $(SELFFAULT_MINUTES) \
	  2>&1; echo $$? > $(SELFFAULT_BUILD)/campaign-guard.status; } | tee $(SELFFAULT_BUILD)/campaign-guard.log; \
	exit $$(cat $(SELFFAULT_BUILD)/campaign-guard.status)

# Faults of known outcome through the same flow, and the safety faults the
# campaign found, each with the class the specification asks for
EXTRA_RESULTS += $(RESULTS)/selffault/known $(RESULTS)/selffault/safety $(RESULTS)/selffault/guard

# One build for both results, so that parallel jobs do not build the same
# harness twice at once. The first unit builds alone, so that the other two
# find the harness objects in ccache.
SELFFAULT_SUBMAKE = --no-print-directory -f $(firstword $(MAKEFILE_LIST)) ROOT=$(ABS_ROOT) BUILD=$(ABS_BUILD)

$(RESULTS)/selffault-build: FORCE
	@mkdir -p $(@D) $(SELFFAULT_BUILD)
	@if { $(MAKE) $(SELFFAULT_SUBMAKE) $(SELFFAULT_BUILD)/uvl_misr/obj/Vuvl_top && \
	      $(MAKE) $(SELFFAULT_SUBMAKE) $(SELFFAULT_BUILD)/uvl_seq/obj/Vuvl_top \
	        $(SELFFAULT_BUILD)/uvl_guard/obj/Vuvl_top; } \
	    > $(SELFFAULT_BUILD)/build.log 2>&1; then echo pass > $@; else echo no-build > $@; fi

$(RESULTS)/selffault/%: $(RESULTS)/selffault-build FORCE
	@mkdir -p $(@D) $(SELFFAULT_BUILD)
	@rm -f $@
	@log=$(SELFFAULT_BUILD)/$*.log; \
	if [ "$$(cat $<)" != pass ]; then \
	  echo no-build > $@; \
	else \
	  rc=0; (cd $(ABS_ROOT) && timeout $(TEST_TIMEOUT) $(PYTHON) dv/selffault/campaign.py \
	    --build $(SELFFAULT_BUILD) --known dv/selffault/$*.tsv --jobs 2) > $$log 2>&1 || rc=$$?; \
	  last=$$(tail -n 1 $$log); \
	  if [ $$rc -eq 124 ]; then echo timeout > $@; \
	  elif [ $$rc -eq 0 ] && [ "$$last" = PASS ]; then echo pass > $@; \
	  else echo fail > $@; fi; \
	fi; \
	echo "selffault/$*: $$(cat $@) (log in $$log)"
