# OpenROAD flow configuration for uvl_top and its units on ASAP7
# UNIT picks the top: uvl_top for the whole block or one of its units for a
# layout of that unit alone, every one from the same sources and SDC.

UVL_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
UNIT ?= uvl_top

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = uvl
export FLOW_VARIANT = $(UNIT)
export VERILOG_FILES = $(addprefix $(UVL_ROOT)/,$(shell cat $(UVL_ROOT)/rtl/uvl_top.f))
export SDC_FILE = $(UVL_ROOT)/syn/uvl_top.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# uvl_seq has a small core and 451 port bits, which fit its core edge at this
# utilization.
CORE_UTILIZATION ?= 40
# The reset synchronizer is two flops, too few for a floorplan sized by
# utilization to hold a row with its tap cells, so it gets the fixed area of
# the platform's smallest example design.
ifeq ($(UNIT),uvl_reset_sync)
CORE_UTILIZATION =
export DIE_AREA = 0 0 16.2 16.2
export CORE_AREA = 1.08 1.08 15.12 15.12
endif
export CORE_UTILIZATION
export PLACE_DENSITY = 0.6
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
