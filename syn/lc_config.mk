# =============================================================================
# lc_config.mk : OpenROAD flow configuration for the line-card manager
# =============================================================================

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# -----------------------------------------------------------------------------
# Build size and sources
# -----------------------------------------------------------------------------
# SRC_ROOT is the tree that holds rtl/, normally a snapshot taken by
# syn/Makefile. LC_SIZE names a build (large, small or layout), whose parameters are
# read from its rtl/rz_lc_<size>.f so that synthesis and simulation agree.
# LC_TOP may also name one unit, which is then synthesized on its own with its
# interface ports flattened into plain ports.
LC_SIZE  ?= large
LC_TOP   ?= rz_lc_top
SRC_ROOT ?= $(abspath $(SYN_DIR)/..)

LC_SIZE_FILE := $(SRC_ROOT)/rtl/rz_lc_$(LC_SIZE).f
LC_PARAMS    := $(subst =, ,$(patsubst -G%,%,$(filter -G%,$(shell cat $(LC_SIZE_FILE)))))

ifeq ($(strip $(LC_PARAMS)),)
  $(error no -G parameters found in $(LC_SIZE_FILE))
endif

export PLATFORM           = asap7
export DESIGN_NAME        = $(LC_TOP)
export DESIGN_NICKNAME    = $(if $(filter rz_lc_top,$(LC_TOP)),rz_lc,$(LC_TOP))_$(LC_SIZE)
export VERILOG_FILES      = $(addprefix $(SRC_ROOT)/,$(shell cat $(SRC_ROOT)/rtl/rz_lc_files.f))
export VERILOG_TOP_PARAMS = $(LC_PARAMS)
export VERILOG_DEFINES    = -DRZ_LC_ASAP7_MACROS
export SDC_FILE           = $(SYN_DIR)/constraints.sdc

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
# rz_lc_ram tiles its RAMs with fakeram7_2048x39 and rz_lc_regfile with
# fakeregfile_128x64. The macros have no GDS view.
LC_MACROS = fakeram7_2048x39 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach macro,$(LC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(LC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Units above the platform's keep size stay as hierarchy, so that cells and
# flip-flops can be counted per unit.
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_SLANG_ARGS      = --allow-toplevel-iface-ports --unroll-limit=16384
export SYNTH_ARGS            = -noabc
export SYNTH_HIERARCHICAL    = 1
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE        =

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
# At 40 % the layout build's core would be shorter than the RAM macro, so
# that build is placed at 25 %.
export CORE_UTILIZATION  = $(if $(filter layout,$(LC_SIZE)),25,40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
