# Top-level harness build and test list

ROOT ?= .
BUILD ?= build
VERILATOR ?= verilator
TOP_F ?= rtl/uvl_top.f
CHECK_F ?= rtl/uvl_check.f
TOP_ROOT := $(abspath $(ROOT))
TOP_BUILD := $(abspath $(BUILD))/top

TOP_BIN := $(TOP_BUILD)/obj/Vuvl_top_harness
TOP_CPP := $(sort $(wildcard $(TOP_ROOT)/dv/top/*.cpp)) \
           $(sort $(wildcard $(TOP_ROOT)/dv/model/uvl_*.cpp))

# Fixed seeds: --x-initial unique draws the random initial state from the seed.
# --vpi and inject.vlt let the injection tests upset the design's flops by name
# in this testbench build only.
# The coverage flags leave counts for make coverage, one file per harness.
# -O2 is set through OPT_FAST and OPT_GLOBAL, not CFLAGS, so that the model's
# run-once code (constructors, coverage and VPI registration) keeps the empty
# OPT_SLOW. At -O2 that code costs about 20 CPU seconds of every build.
# ccache, where installed, serves the harness objects to a later build of a
# changed design.
VL_COVERAGE_FLAGS ?= --coverage-line --coverage-user $(TOP_ROOT)/dv/coverage/scope.vlt
TOP_CCACHE := $(shell command -v ccache 2> /dev/null)
TOP_VL_OPT := -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 $(if $(TOP_CCACHE),-MAKEFLAGS OBJCACHE=ccache)
TOP_VL_COMMON := --cc --exe --build --top-module uvl_top -O2 --assert --vpi \
                 --x-assign unique --x-initial unique -j 2 -Wno-fatal -Wno-lint -Wno-style
TOP_CFLAGS := -std=c++17 -I$(TOP_ROOT)/dv/top -I$(TOP_ROOT)/dv/model
TOP_VL_FLAGS := $(TOP_VL_COMMON) $(VL_COVERAGE_FLAGS) $(TOP_VL_OPT) -CFLAGS "$(TOP_CFLAGS)"

# Test list, "name seed" per line. A line without a seed gets an argument that
# the runner refuses, so it fails instead of running with a default.
top_list_lines = $(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$1 ":" ($$2 == "" ? "none" : $$2)}' \
                   $(1) 2>/dev/null)
TOP_TEST_LINES := $(call top_list_lines,$(TOP_ROOT)/dv/top/tests.txt)
TOP_TESTS := $(foreach line,$(TOP_TEST_LINES),$(firstword $(subst :, ,$(line))))
ifeq ($(strip $(TOP_TESTS)),)
# A missing or empty list runs a test name the runner does not know, which fails
TOP_TEST_LINES := missing_test_list:1
TOP_TESTS := missing_test_list
endif
# Lines of over 2.5 CPU seconds, longest first, which make test starts ahead
# of the others so that a parallel run does not end on one of them
TOP_SLOW_TESTS := diag_abort_rerun_l1 check_abort_every_cycle_diag tap_tck_slow tap_rst_n_held \
                  tap_ownership_random_s91 partition_selftest tap_tck_40mhz \
                  tap_ownership_random_s90 tap_rst_n_mid_access check_abort_every_cycle \
                  tap_same_cycle_start selffault_reference check_capture_mfg mfg_capture_sweep \
                  tap_trst_mid_access mfg_compressed_l200 check_abort_train_mfg tap_refusal diag_cost \
                  probe_sequence_settings probe_sticky_tap_start wdog_minimum_writes \
                  probe_sticky_parity probe_sticky_parity_mfg probe_sticky_train probe_sticky_toggle \
                  probe_sticky_train_mfg probe_parity_idle deny_answer_at_bound check_abort_train \
                  run_lock_window_tap inject_onehot_sweep check_droop_train abort_retry_gap \
                  otp_order_diag
$(foreach line,$(TOP_TEST_LINES),$(eval \
  TOP_ARGS_$(firstword $(subst :, ,$(line))) := +test=$(firstword $(subst :, ,$(line))) \
    +seed=$(lastword $(subst :, ,$(line))) +verilator+seed+$(lastword $(subst :, ,$(line))) \
    +verilator+rand+reset+2))

.PHONY: top-build top-config-build top-metrics FORCE

$(TOP_BIN): FORCE
	@mkdir -p $(TOP_BUILD)/obj
	cd $(TOP_ROOT) && $(VERILATOR) $(TOP_VL_FLAGS) --Mdir $(TOP_BUILD)/obj -o $(TOP_BIN) \
	  $(TOP_ROOT)/dv/top/inject.vlt -f $(TOP_F) -f $(CHECK_F) $(TOP_CPP)

top-build: $(TOP_BIN)

# Second configuration: two partition-side scan-enable stages and three
# Q-channel ports, with the same values given to the harness. It runs the
# tests of tests_config.txt and leaves no coverage counts, so make coverage
# measures the shipped build alone.
TOP_CONFIG_BUILD := $(abspath $(BUILD))/top-config
TOP_CONFIG_BIN := $(TOP_CONFIG_BUILD)/obj/Vuvl_top_harness
TOP_CONFIG_VL_FLAGS := $(TOP_VL_COMMON) $(TOP_VL_OPT) -GSCAN_EN_PART_STAGES=2 -GNUM_QPORTS=3 \
                       -CFLAGS "$(TOP_CFLAGS) -DUVL_SCAN_EN_PART_STAGES=2 -DUVL_NUM_QPORTS=3"
TOP_CONFIG_LINES := $(call top_list_lines,$(TOP_ROOT)/dv/top/tests_config.txt)
ifeq ($(strip $(TOP_CONFIG_LINES)),)
TOP_CONFIG_LINES := missing_config_list:1
endif
TOP_CONFIG_TESTS := $(foreach line,$(TOP_CONFIG_LINES),$(firstword $(subst :, ,$(line))))
$(foreach line,$(TOP_CONFIG_LINES),$(eval \
  TOP_CONFIG_ARGS_$(firstword $(subst :, ,$(line))) := +test=$(firstword $(subst :, ,$(line))) \
    +seed=$(lastword $(subst :, ,$(line))) +verilator+seed+$(lastword $(subst :, ,$(line))) \
    +verilator+rand+reset+2))

$(TOP_CONFIG_BIN): FORCE
	@mkdir -p $(TOP_CONFIG_BUILD)/obj
	cd $(TOP_ROOT) && $(VERILATOR) $(TOP_CONFIG_VL_FLAGS) --Mdir $(TOP_CONFIG_BUILD)/obj \
	  -o $(TOP_CONFIG_BIN) $(TOP_ROOT)/dv/top/inject.vlt -f $(TOP_F) -f $(CHECK_F) $(TOP_CPP)

top-config-build: $(TOP_CONFIG_BIN)

# The default run size (16 intervals of 256 patterns, L = 200) for the cycle
# budget. It takes several minutes, so it is not in the test list.
.PHONY: top-full
top-full: $(TOP_BIN)
	@mkdir -p $(TOP_BUILD)/bist_full
	@cd $(TOP_BUILD)/bist_full && $(TOP_BIN) +test=bist_full +seed=27 +verilator+seed+27 \
	  +verilator+rand+reset+2 > run.log 2>&1; rc=$$?; \
	grep -e '^metric ' -e ERROR run.log || true; \
	last=$$(tail -n 1 run.log); echo "bist_full: $$last"; [ $$rc -eq 0 ] && [ "$$last" = PASS ]

# Measured figures from the last test-top run
TOP_METRIC_TESTS := bist_l200 capture_sweep abort_shift abort_launch_capture abort_capture \
                    otp_double_bit otp_read_error diag_cost diag_abort_rerun \
                    diag_table_uncorrectable inject_onehot_seq inject_onehot_occ \
                    inject_onehot_isol inject_onehot_store inject_prpg_ring inject_misr_bit \
                    inject_config_copy inject_compare_tree_a inject_compare_tree_b

top-metrics:
	@for test in $(TOP_METRIC_TESTS); do \
	  log=$(TOP_BUILD)/$$test/run.log; \
	  if [ -f $$log ] && grep -q '^metric ' $$log; then \
	    grep '^metric ' $$log | sed "s/^metric /$$test: /"; \
	  else echo "$$test: no measurement (test not run or failed early)"; fi; \
	done
	@worst=$$(cat $(TOP_BUILD)/*/run.log 2>/dev/null | \
	  awk '/^metric (abort|bist_fault)_to_rh_req_cycles/ {seen = 1; if ($$3 > w) w = $$3} \
	       END {if (seen) print w; else print "none"}'); \
	echo "abort or BIST fault to rh_req, worst seen: $$worst cycles (limit 256)"

ifeq ($(origin VL_SIM_FLAGS),undefined)
# Standalone use, make -f dv/top/top.mk test-top
SHELL := bash
.PHONY: test-top
test-top: $(TOP_BIN) $(TOP_CONFIG_BIN)
	@fail=0; known=$$(awk '!/^[[:space:]]*(#|$$)/ {print $$1}' $(TOP_ROOT)/dv/known_failures.txt 2>/dev/null); \
	run_list() { \
	  local bin=$$1 dir=$$2 group=$$3 line name seed; shift 3; \
	  for line in "$$@"; do \
	    name=$${line%%:*}; seed=$${line##*:}; mkdir -p $$dir/$$name; \
	    if (cd $$dir/$$name && $$bin +test=$$name +seed=$$seed +verilator+seed+$$seed \
	        +verilator+rand+reset+2 > run.log 2>&1) && [ "$$(tail -n 1 $$dir/$$name/run.log)" = PASS ]; then \
	      echo "$$group/$$name: PASS"; \
	    elif grep -qx "$$group/$$name" <<< "$$known"; then echo "$$group/$$name: FAIL (known failure)"; \
	    else echo "$$group/$$name: FAIL (log in $$dir/$$name/run.log)"; fail=$$((fail + 1)); fi; \
	  done; \
	}; \
	run_list $(TOP_BIN) $(TOP_BUILD) top $(TOP_TEST_LINES); \
	run_list $(TOP_CONFIG_BIN) $(TOP_CONFIG_BUILD) top-config $(TOP_CONFIG_LINES); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) top-metrics; \
	[ $$fail -eq 0 ]
FORCE:
else
# Print the measured figures after the project's test-top summary inputs
top-metrics: $(TOP_TESTS:%=$(RESULTS)/top/%)
test-top: top-metrics

# Results of the second configuration, run as the top/ results are
TOP_CONFIG_RESULTS := $(TOP_CONFIG_TESTS:%=$(RESULTS)/top-config/%)

$(RESULTS)/top-config-build: FORCE
	@mkdir -p $(@D) $(TOP_CONFIG_BUILD)
	@if $(MAKE) --no-print-directory $(TOP_CONFIG_BIN) > $(TOP_CONFIG_BUILD)/build.log 2>&1; then \
	  echo pass > $@; else echo no-build > $@; fi

$(RESULTS)/top-config/%: $(RESULTS)/top-config-build FORCE
	$(call top_result,$(TOP_CONFIG_BUILD)/$*,$(TOP_CONFIG_BIN),$(if $(TOP_CONFIG_ARGS_$*),$(TOP_CONFIG_ARGS_$*),+test=$* +seed=none))
endif
