# =============================================================================
# config.mk : OpenROAD flow setup for Silverton-HTM on ASAP7
# =============================================================================

STV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM        = asap7
export DESIGN_NAME    ?= stv_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Every .sv or .v word of the file list, packages first as the list gives them
STV_FILE_LIST       ?= $(STV_ROOT)/rtl/stv.f
STV_FILES           ?= $(filter %.sv %.v,$(shell sed -e 's|//.*||' $(STV_FILE_LIST)))
export VERILOG_FILES = $(addprefix $(STV_ROOT)/,$(STV_FILES))
export VERILOG_DEFINES = -DSTV_ASAP7 $(STV_DEFINES)
export VERILOG_TOP_PARAMS ?= $(STV_TOP_PARAMS)
export SDC_FILE        = $(STV_ROOT)/syn/constraint.sdc
export STV_SYN_DIR     = $(STV_ROOT)/syn

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# -noabc only drops the generic abc inside yosys synth. The flow still maps
# the netlist with its own abc call afterwards, so units are kept as separate
# modules and mapped with the area script. A flat netlist mapped with the
# speed script did not finish in 20 minutes for the layout build.
export SYNTH_HIERARCHICAL = 1
export ABC_AREA           = 1

# The platform adder map is left out on purpose.
export ADDER_MAP_FILE :=

# -----------------------------------------------------------------------------
# Macros used by the RAM wrappers
# -----------------------------------------------------------------------------

STV_MACROS = fakeram_256x64 \
             fakeram_512x8 \
             fakeram_32x46 \
             fakeregfile_128x64 \
             fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(STV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(STV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55
export MACRO_PLACE_HALO  = 2 2
