# Layout and netlist checks on the OpenROAD flow, outside CI

# Layout units, largest first
# The controller's reset synchronizer is a unit of its own, so the joined
# timing has every cell of uvl_top.
PNR_UNITS ?= uvl_access uvl_xmask uvl_store uvl_compact uvl_guard uvl_diag uvl_prpg \
             uvl_seq uvl_isol uvl_occ uvl_misr uvl_decomp uvl_reset_sync
PNR_BUILD ?= $(ABS_BUILD)/pnr
PNR_JOBS ?= 2
PNR_CORES ?= 2
# The flow's own makefile is not safe under -j or -k, so it gets none of our
# make flags.
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -C $(PNR_BUILD) \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ABS_ROOT)/syn/config.mk NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-check pnr-joined pnr-flow-home netlist-test netlist-x

pnr-flow-home:
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }

# One layout per unit
# The flow skips the steps whose results are already there, so a second run
# only reports.
$(PNR_BUILD)/%.done: pnr-flow-home FORCE
	@mkdir -p $(PNR_BUILD)
	@$(PNR_FLOW) UNIT=$* > $(PNR_BUILD)/$*.log 2>&1 || \
	  { echo "pnr: flow failed for $* (log in $(PNR_BUILD)/$*.log)"; exit 1; }
	$(PNR_FLOW) UNIT=$* run RUN_SCRIPT=$(ABS_ROOT)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report \
	  > /dev/null 2>&1 || { echo "pnr: report failed for $*"; exit 1; }
	@touch $@

# Joined timing
# uvl_top is read as its unit layouts wired together, each with its own
# parasitics, so paths between units are timed whole. OpenSTA runs on its own
# here because it keeps the units as hierarchy, and the flow supplies the
# library lists.
STA ?= sta
PNR_JOINED = $(PNR_BUILD)/joined
PNR_GLUE_V = $(PNR_JOINED)/uvl_top_glue.v

pnr-joined: pnr-flow-home
	@mkdir -p $(PNR_JOINED)
	TOP_F=$(TOP_F) GLUE_V=$(PNR_GLUE_V) PNR_UNITS="$(PNR_UNITS)" $(YOSYS) -q -c syn/pnr_glue.tcl
	@libs() { $(PNR_FLOW) UNIT=uvl_top print-$$1 | sed -n "s/^$$1: //p"; }; \
	CORNERS="WC BC" WC_LIB_FILES="$$(libs WC_LIB_FILES)" BC_LIB_FILES="$$(libs BC_LIB_FILES)" \
	UNITS_DIR=$(PNR_BUILD)/results/asap7/uvl RESULTS_DIR=$(PNR_JOINED) GLUE_V=$(PNR_GLUE_V) \
	PNR_UNITS="$(PNR_UNITS)" SDC_FILE=$(ABS_ROOT)/syn/uvl_top.sdc \
	  $(STA) -no_splash -exit $(ABS_ROOT)/syn/pnr_joined.tcl > $(PNR_JOINED)/pnr_joined.log 2>&1 || \
	  { echo "pnr: joined timing failed (log in $(PNR_JOINED)/pnr_joined.log)"; exit 1; }

pnr-check:
	$(PYTHON) syn/pnr_check.py $(PNR_BUILD) $(PNR_UNITS)

pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(PNR_UNITS:%=$(PNR_BUILD)/%.done) || status=1; \
	$(MAKE) --no-print-directory pnr-joined || status=1; \
	$(MAKE) --no-print-directory pnr-check; \
	exit $$status

# Synthesized netlist of the whole block
NETLIST_BUILD ?= $(ABS_BUILD)/netlist
NETLIST_SYNTH_V = $(NETLIST_BUILD)/results/asap7/uvl/uvl_top/1_2_yosys.v
NETLIST_V ?= $(NETLIST_SYNTH_V)
NETLIST_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory \
  -C $(NETLIST_BUILD) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ABS_ROOT)/syn/config.mk \
  UNIT=uvl_top NUM_CORES=$(PNR_CORES)

$(NETLIST_SYNTH_V): pnr-flow-home FORCE
	@mkdir -p $(NETLIST_BUILD)
	$(NETLIST_FLOW) synth > $(NETLIST_BUILD)/synth.log 2>&1 || \
	  { echo "netlist: synthesis failed (log in $(NETLIST_BUILD)/synth.log)"; exit 1; }

include $(ROOT)/dv/netlist/netlist.mk
