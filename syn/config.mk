# =============================================================================
# config.mk : OpenROAD flow configuration for the scheduler
# =============================================================================

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# -----------------------------------------------------------------------------
# Build size and sources
# -----------------------------------------------------------------------------
# SRC_ROOT is the tree that holds rtl/, normally a snapshot taken by
# syn/Makefile. DESIGN_TOP may also name one unit, which is then synthesized on
# its own with its interface ports flattened into plain ports.
N_PORTS    ?= 64
DESIGN_TOP ?= rz_top
SRC_ROOT   ?= $(abspath $(SYN_DIR)/..)

export PLATFORM           = asap7
export DESIGN_NAME        = $(DESIGN_TOP)
export DESIGN_NICKNAME    = $(if $(filter rz_top,$(DESIGN_TOP)),rz,$(DESIGN_TOP))_n$(N_PORTS)
export VERILOG_FILES      = $(addprefix $(SRC_ROOT)/,$(shell cat $(SRC_ROOT)/rtl/rz_files.f))
export VERILOG_TOP_PARAMS = N_PORTS $(N_PORTS)
export SDC_FILE           = $(SYN_DIR)/constraints.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Hierarchy is kept so that cells and flip-flops can be counted per unit.
export SYNTH_HDL_FRONTEND     = slang
# The async engine's N x N loops unroll 4,096 times at N = 64, just over the
# front end's default limit of 4,000.
export SYNTH_SLANG_ARGS       = --allow-toplevel-iface-ports --unroll-limit=16384
export SYNTH_ARGS             = -noabc
export SYNTH_HIERARCHICAL     = 1
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/keep_units.tcl
export SYNTH_MEMORY_MAX_BITS  = 4096
export ADDER_MAP_FILE         =

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
