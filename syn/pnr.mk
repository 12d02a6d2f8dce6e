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

PNR_RESULTS = $(PNR_BUILD)/results/asap7/uvl
PNR_LOGS = $(PNR_BUILD)/logs/asap7/uvl
PNR_CHECK = $(PYTHON) $(ABS_ROOT)/syn/pnr_check.py

# Scratch synthesis of the current sources, for the fingerprints
# It has a build folder of its own, so checking a layout folder never writes
# into it.
PNR_FRESH ?= $(ABS_BUILD)/pnr-fresh
PNR_FRESH_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -C $(PNR_FRESH) \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ABS_ROOT)/syn/config.mk NUM_CORES=1

.PHONY: pnr pnr-check pnr-joined pnr-fingerprints pnr-adopt pnr-flow-home netlist-test netlist-x

pnr-flow-home:
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }

# Fingerprint of the current sources
# The flow's own synthesis steps run on the unit from scratch, and the
# netlist they write is what the layout's floorplan would read.
$(PNR_FRESH)/%.fingerprint: pnr-flow-home FORCE
	@mkdir -p $(PNR_FRESH)
	@rm -rf $@ $(PNR_FRESH)/results/asap7/uvl/$* $(PNR_FRESH)/logs/asap7/uvl/$*
	@$(PNR_FRESH_FLOW) UNIT=$* do-yosys-canonicalize do-yosys > $(PNR_FRESH)/$*.log 2>&1 || \
	  { echo "pnr: synthesis of $* failed (log in $(PNR_FRESH)/$*.log)"; exit 1; }
	@$(PNR_CHECK) fingerprint $(PNR_FRESH)/results/asap7/uvl/$*/1_2_yosys.v \
	  $(PNR_FRESH)/results/asap7/uvl/$*/1_2_yosys.sdc $(ABS_ROOT)/syn/config.mk > $@.tmp
	@mv $@.tmp $@

pnr-fingerprints: $(PNR_UNITS:%=$(PNR_FRESH)/%.fingerprint)

# One layout per unit
# A current layout is kept and the flow is not called for it, because the
# flow would see newer source files and start again. A stale one is removed
# first, and an unfinished one from the same sources is resumed. A copy of
# the configuration taken at the start goes into the fingerprint. A layout
# whose sources or configuration changed while it ran is removed, because it
# matches neither. Only the files that the report, the joined timing and the
# fingerprint read are kept afterwards.
$(PNR_BUILD)/%.done: $(PNR_FRESH)/%.fingerprint
	@mkdir -p $(PNR_BUILD)
	@results=$(PNR_RESULTS)/$*; \
	state=$$($(PNR_CHECK) state $(PNR_BUILD) $(PNR_FRESH) $*); \
	echo "pnr: $* $$state"; \
	case $$state in \
	  current*) ;; \
	  unknown*) echo "pnr: $* has a layout of unknown sources, remove it or adopt it"; exit 1 ;; \
	  *) \
	    case $$state in resume*) ;; *) \
	      rm -rf $$results $(PNR_LOGS)/$* $(PNR_BUILD)/reports/asap7/uvl/$* \
	        $(PNR_BUILD)/objects/asap7/uvl/$*; \
	      mkdir -p $$results; cp $(ABS_ROOT)/syn/config.mk $$results/config.mk ;; \
	    esac; \
	    $(PNR_FLOW) UNIT=$* > $(PNR_BUILD)/$*.log 2>&1 || \
	      { echo "pnr: flow failed for $* (log in $(PNR_BUILD)/$*.log)"; exit 1; }; \
	    $(PNR_CHECK) fingerprint $$results/1_2_yosys.v $$results/1_2_yosys.sdc $$results/config.mk \
	      > $$results/fingerprint.tmp; \
	    $(PNR_CHECK) fingerprint $$results/1_2_yosys.v $$results/1_2_yosys.sdc $(ABS_ROOT)/syn/config.mk \
	      > $$results/fingerprint.now; \
	    if ! cmp -s $$results/fingerprint.now $$results/fingerprint.tmp; then \
	      echo "pnr: syn/config.mk changed during the layout of $*"; rm -rf $$results; exit 1; \
	    fi; \
	    if ! cmp -s $$results/fingerprint.tmp $<; then \
	      echo "pnr: sources of $* changed during its layout"; rm -rf $$results; exit 1; \
	    fi; \
	    mv $$results/fingerprint.tmp $$results/fingerprint.txt; \
	    kept="$$($(PNR_CHECK) kept)"; \
	    for file in $$results/*; do \
	      [[ " $$kept " == *" $${file##*/} "* ]] || rm -rf $$file; \
	    done ;; \
	esac; \
	report=$(PNR_LOGS)/$*/pnr_report.log; \
	if [ ! -f $$report ] || [ $$report -ot $$results/6_final.odb ] || \
	   [ $$report -ot $(ABS_ROOT)/syn/pnr_report.tcl ] || [ $$report -ot $(ABS_ROOT)/syn/pnr_util.tcl ]; then \
	  $(PNR_FLOW) UNIT=$* run \
	    RUN_SCRIPT=$(ABS_ROOT)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report > /dev/null 2>&1 || \
	    { echo "pnr: report failed for $*"; exit 1; }; \
	fi
	@touch $@

# Layouts from before fingerprints were kept
# A routed unit without a fingerprint can be given one when its netlist and
# SDC match the current sources and PNR_ADOPT_CONFIG names the configuration
# it was laid out with.
pnr-adopt: pnr-fingerprints
	@[ -n "$(PNR_ADOPT_CONFIG)" ] || { echo "pnr-adopt: PNR_ADOPT_CONFIG is not set"; exit 1; }
	$(PNR_CHECK) adopt $(PNR_BUILD) $(PNR_FRESH) $(abspath $(PNR_ADOPT_CONFIG)) $(PNR_UNITS)

# Joined timing
# uvl_top is read as its unit layouts wired together, each with its own
# parasitics, so paths between units are timed whole. OpenSTA runs on its own
# here because it keeps the units as hierarchy, and the flow supplies the
# library lists. The fingerprints of the units read are kept with the result.
STA ?= sta
PNR_JOINED = $(PNR_BUILD)/joined
PNR_GLUE_V = $(PNR_JOINED)/uvl_top_glue.v

pnr-joined: pnr-flow-home
	@mkdir -p $(PNR_JOINED)
	@rm -f $(PNR_JOINED)/pnr_joined.log $(PNR_JOINED)/units.txt
	TOP_F=$(TOP_F) GLUE_V=$(PNR_GLUE_V) PNR_UNITS="$(PNR_UNITS)" $(YOSYS) -q -c syn/pnr_glue.tcl
	@for unit in $(PNR_UNITS); do \
	  stamp=$(PNR_RESULTS)/$$unit/fingerprint.txt; \
	  echo "$$unit $$(if [ -f $$stamp ]; then echo $$(cat $$stamp); else echo none; fi)"; \
	done > $(PNR_JOINED)/units.tmp
	@libs() { $(PNR_FLOW) UNIT=uvl_top print-$$1 | sed -n "s/^$$1: //p"; }; \
	CORNERS="WC BC" WC_LIB_FILES="$$(libs WC_LIB_FILES)" BC_LIB_FILES="$$(libs BC_LIB_FILES)" \
	UNITS_DIR=$(PNR_RESULTS) RESULTS_DIR=$(PNR_JOINED) GLUE_V=$(PNR_GLUE_V) \
	PNR_UNITS="$(PNR_UNITS)" SDC_FILE=$(ABS_ROOT)/syn/uvl_top.sdc \
	  $(STA) -no_splash -exit $(ABS_ROOT)/syn/pnr_joined.tcl > $(PNR_JOINED)/pnr_joined.log 2>&1 || \
	  { echo "pnr: joined timing failed (log in $(PNR_JOINED)/pnr_joined.log)"; exit 1; }
	@mv $(PNR_JOINED)/units.tmp $(PNR_JOINED)/units.txt

# Pass check
# The fingerprints of the current sources are made again here unless make
# pnr has just made them.
pnr-check: $(if $(PNR_FRESH_MADE),,pnr-fingerprints)
	$(PNR_CHECK) check $(PNR_BUILD) $(PNR_FRESH) $(PNR_UNITS)

pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(PNR_UNITS:%=$(PNR_BUILD)/%.done) || status=1; \
	$(MAKE) --no-print-directory pnr-joined || status=1; \
	$(MAKE) --no-print-directory pnr-check PNR_FRESH_MADE=1 || status=1; \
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
