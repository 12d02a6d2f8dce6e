# OpenROAD flow configuration for uvl_top on ASAP7

UVL_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM = asap7
export DESIGN_NAME = uvl_top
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
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.6
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
