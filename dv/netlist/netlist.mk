# Simulation of the synthesized uvl_top netlist with the ASAP7 cell models

ASAP7_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7_CELL_DIR)/*RVT*.v)) $(ASAP7_CELL_DIR)/empty.v

# Verilator gets our own models of the sequential cells in place of the
# platform's UDP tables, which it evaluates without flop semantics.
ASAP7_VL_MODELS = $(foreach model,$(ASAP7_CELL_MODELS),$(if $(findstring _SEQ_,$(model)),,$(model))) \
                  $(ABS_ROOT)/dv/netlist/asap7_seq_models.sv
IVERILOG ?= iverilog
VVP ?= vvp

# Top-level test on the netlist
# The harness of the RTL tests is built unchanged against the netlist. The
# cell models' specify blocks carry only zero delays, so Verilator may ignore
# them.
NETLIST_TEST ?= bist_short
NETLIST_TEST_SEED = $(shell awk '$$1 == "$(NETLIST_TEST)" {print $$2}' $(ABS_ROOT)/dv/top/tests.txt)
NETLIST_BIN = $(NETLIST_BUILD)/obj/Vuvl_top_netlist

$(NETLIST_BIN): $(NETLIST_V) $(ABS_ROOT)/dv/netlist/asap7_seq_models.sv
	@mkdir -p $(NETLIST_BUILD)/obj
	cd $(ABS_ROOT) && $(VERILATOR) --cc --exe --build --top-module uvl_top -O2 --vpi \
	  --x-assign unique --x-initial unique -j $(VL_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -Wno-SPECIFYIGN -CFLAGS "-O2 -std=c++17 -I$(ABS_ROOT)/dv/top -I$(ABS_ROOT)/dv/model" \
	  --Mdir $(NETLIST_BUILD)/obj -o $(NETLIST_BIN) \
	  $(NETLIST_V) $(ASAP7_VL_MODELS) $(TOP_CPP) > $(NETLIST_BUILD)/verilator.log 2>&1 || \
	  { echo "netlist-test: Verilator build failed (log in $(NETLIST_BUILD)/verilator.log)"; exit 1; }

netlist-test: $(NETLIST_BIN)
	@[ -n "$(NETLIST_TEST_SEED)" ] || { echo "netlist-test: $(NETLIST_TEST) has no seed in the test list"; exit 1; }
	@mkdir -p $(NETLIST_BUILD)/$(NETLIST_TEST)
	@cd $(NETLIST_BUILD)/$(NETLIST_TEST) && $(NETLIST_BIN) +test=$(NETLIST_TEST) \
	  +seed=$(NETLIST_TEST_SEED) +verilator+seed+$(NETLIST_TEST_SEED) +verilator+rand+reset+2 \
	  > run.log 2>&1; rc=$$?; last=$$(tail -n 1 run.log); \
	echo "netlist-test $(NETLIST_TEST): $$last (log in $(NETLIST_BUILD)/$(NETLIST_TEST)/run.log)"; \
	[ $$rc -eq 0 ] && [ "$$last" = PASS ]

# Start from X in Icarus
netlist-x: $(NETLIST_V)
	@mkdir -p $(NETLIST_BUILD)/x
	$(IVERILOG) -g2012 -o $(NETLIST_BUILD)/x/sim -s tb_uvl_netlist_x \
	  $(ABS_ROOT)/dv/netlist/tb_uvl_netlist_x.sv $(NETLIST_V) $(ASAP7_CELL_MODELS) \
	  > $(NETLIST_BUILD)/x/build.log 2>&1 || \
	  { echo "netlist-x: Icarus build failed (log in $(NETLIST_BUILD)/x/build.log)"; exit 1; }
	@cd $(NETLIST_BUILD)/x && $(VVP) -n sim > run.log 2>&1; rc=$$?; \
	grep -e ERROR -e samples -e "at start" run.log | head -n 21 || true; \
	if [ $$rc -eq 0 ] && grep -qx PASS run.log && ! grep -qx FAIL run.log; then result=PASS; else result=FAIL; fi; \
	echo "netlist-x: $$result (log in $(NETLIST_BUILD)/x/run.log)"; \
	[ $$result = PASS ]
