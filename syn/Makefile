# =============================================================================
# Makefile : synthesis, timing and layout with the OpenROAD flow
# =============================================================================

N_PORTS     ?= 64
PNR_N_PORTS ?= 4
PNR_STEP    ?= finish
FLOW_CORES  ?= 4

UNITS := rz_voq_state rz_weight_sorter rz_greedy_matcher rz_iter_matcher \
         rz_async_engine rz_reconfig_seq rz_regs

SYN_DIR  := $(abspath .)
REPO_DIR := $(abspath ..)
RTL_LIST := $(shell cat $(REPO_DIR)/rtl/rz_files.f)
SCHED_FILES := $(RTL_LIST) rtl/rz_files.f

export TMPDIR := /tmp

ifeq ($(strip $(FLOW_HOME)),)
  $(error FLOW_HOME must name the OpenROAD flow directory)
endif

ifeq ($(strip $(BUILD)),)
  $(error BUILD must name an absolute build directory)
endif

# One flow run per size and top, each on its own snapshot of the RTL so that a
# long run is not disturbed by edits to the tree
SYNTH_DIR = $(BUILD)/n$(N_PORTS)
PNR_DIR   = $(BUILD)/n$(PNR_N_PORTS)
FLOW      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(SYN_DIR)/config.mk NUM_CORES=$(FLOW_CORES)

# $(call snapshot,folder,files): a file is copied only when its content
# differs, so that it is newer than every flow output and nothing else is
# rebuilt
define snapshot
mkdir -p $(1)/rtl
cd $(REPO_DIR) && for file in $(2); do \
  cmp -s $$file $(1)/$$file || cp $$file $(1)/$$file; \
done
endef

.PHONY: synth synth-snapshot synth-units pnr

# -----------------------------------------------------------------------------
# Whole-design timing at the slow corner, over timing models of the units
# -----------------------------------------------------------------------------
# The flat netlist of the large build does not fit in memory, so each unit is
# synthesized on its own, as in synth-units, and OpenSTA writes a Liberty
# timing model of it. The top is read against empty copies of the units, so
# its netlist holds only the unit instances and their wiring, and it is timed
# with the models in place of the units. Every path that crosses a unit
# boundary is timed there, including those that pass through a unit
# combinationally.
TOP_DIR   = $(SYNTH_DIR)_top
TOP_YOSYS  = read_slang -GN_PORTS=$(N_PORTS) -f $(TOP_DIR)/stubs/stubs.f --top rz_top \
             --keep-hierarchy; hierarchy -top rz_top; \
             $(foreach unit,$(UNITS),rename $(unit)$$rz_top.u_$(unit:rz_%=%) $(unit); \
             chtype -set $(unit) rz_top/u_$(unit:rz_%=%); blackbox $(unit);) \
             opt_clean; select rz_top; write_verilog -noattr -noexpr -selected $(TOP_DIR)/rz_top.v

# Under make -j the units synthesize side by side. Their netlists are loaded
# for the models one at a time, because the largest take most of the memory.
MODEL_LOCK = $(SYNTH_DIR)_units/model.lock

synth-snapshot:
	$(call snapshot,$(SYNTH_DIR)_units/src,$(SCHED_FILES))

unit-model-%: synth-snapshot
	$(FLOW) WORK_HOME=$(SYNTH_DIR)_$* SRC_ROOT=$(SYNTH_DIR)_units/src \
	  N_PORTS=$(N_PORTS) DESIGN_TOP=$* synth
	flock $(MODEL_LOCK) $(FLOW) WORK_HOME=$(SYNTH_DIR)_$* SRC_ROOT=$(SYNTH_DIR)_units/src \
	  N_PORTS=$(N_PORTS) DESIGN_TOP=$* run \
	  RUN_SCRIPT=$(SYN_DIR)/unit_model.tcl RUN_LOG_NAME_STEM=rz_model

synth: $(addprefix unit-model-,$(UNITS))
	mkdir -p $(TOP_DIR)
	cd $(SYNTH_DIR)_units/src && python3 $(SYN_DIR)/unit_stubs.py --files rtl/rz_files.f \
	  --top rtl/rz_top.sv --out $(TOP_DIR)/stubs $(UNITS)
	cd $(SYNTH_DIR)_units/src && yosys -q -l $(TOP_DIR)/yosys.log -p '$(TOP_YOSYS)'
	RZ_LIBS="$(foreach unit,$(UNITS),$(SYNTH_DIR)_$(unit)/results/asap7/$(unit)_n$(N_PORTS)/base/$(unit)_WC.lib)" \
	RZ_NETLIST=$(TOP_DIR)/rz_top.v RZ_SDC=$(SYN_DIR)/constraints.sdc \
	RZ_REPORT=$(TOP_DIR)/rz_top_timing.txt \
	RZ_UNITS="$(foreach unit,$(UNITS),u_$(unit:rz_%=%))" \
	  sta -no_init -exit $(SYN_DIR)/top_timing.tcl > $(TOP_DIR)/sta.log 2>&1 \
	  || { tail -20 $(TOP_DIR)/sta.log; exit 1; }
	cat $(TOP_DIR)/rz_top_timing.txt

# Each unit on its own, for a build too large to synthesize whole. Paths that
# cross a unit boundary are cut there and see the SDC's I/O budget instead.
# UNITS may also name a submodule with an N_PORTS parameter (rz_voq_row).
synth-units:
	$(call snapshot,$(SYNTH_DIR)_units/src,$(SCHED_FILES))
	@failed=""; \
	for unit in $(UNITS); do \
	  $(FLOW) WORK_HOME=$(SYNTH_DIR)_$$unit SRC_ROOT=$(SYNTH_DIR)_units/src \
	    N_PORTS=$(N_PORTS) DESIGN_TOP=$$unit synth && \
	  RZ_STAGE=synth $(FLOW) WORK_HOME=$(SYNTH_DIR)_$$unit \
	    SRC_ROOT=$(SYNTH_DIR)_units/src N_PORTS=$(N_PORTS) DESIGN_TOP=$$unit run \
	    RUN_SCRIPT=$(SYN_DIR)/report.tcl RUN_LOG_NAME_STEM=rz_report \
	  || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units: failed:$$failed"; exit 1; fi

# -----------------------------------------------------------------------------
# Layout at reduced size, both corners
# -----------------------------------------------------------------------------
# PNR_STEP=grt stops after global routing, for a run too long to route in full.
pnr:
	$(call snapshot,$(PNR_DIR)/src,$(SCHED_FILES))
	$(FLOW) WORK_HOME=$(PNR_DIR) SRC_ROOT=$(PNR_DIR)/src N_PORTS=$(PNR_N_PORTS) $(PNR_STEP)
	RZ_STAGE=$(PNR_STEP) $(FLOW) WORK_HOME=$(PNR_DIR) SRC_ROOT=$(PNR_DIR)/src \
	  N_PORTS=$(PNR_N_PORTS) run RUN_SCRIPT=$(SYN_DIR)/report.tcl RUN_LOG_NAME_STEM=rz_report

# =============================================================================
# Line-card manager
# =============================================================================
# Builds are named after their rtl/rz_lc_<size>.f, which holds the parameters.
# The RAMs are mapped to ASAP7 macros, which are counted from the netlist.
LC_SYNTH_SIZE ?= large
LC_PNR_SIZE   ?= layout
LC_PNR_STEP   ?= finish

LC_RTL_LIST := $(shell cat $(REPO_DIR)/rtl/rz_lc_files.f) \
               rtl/rz_lc_files.f rtl/rz_lc_large.f rtl/rz_lc_small.f \
               rtl/rz_lc_layout.f

LC_SYNTH_DIR = $(BUILD)/$(LC_SYNTH_SIZE)
LC_PNR_DIR   = $(BUILD)/$(LC_PNR_SIZE)_pnr
LC_FLOW      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(SYN_DIR)/lc_config.mk NUM_CORES=$(FLOW_CORES)

define lc_macro_count
@netlist=$(1)/results/asap7/rz_lc_$(2)/base/1_2_yosys.v; \
macros=$$(grep -cE '^ *(fakeram7|fakeregfile)_[0-9x]+ ' $$netlist); \
echo "design rz_lc_$(2) RAM macros $$macros"; \
test "$$macros" -gt 0 || { echo "FAIL: no RAM macro in $$netlist"; exit 1; }
endef

.PHONY: synth-lc synth-lc-snapshot synth-lc-units synth-lc-top pnr-lc

# -----------------------------------------------------------------------------
# Synthesis and timing at the slow corner
# -----------------------------------------------------------------------------
synth-lc:
	$(call snapshot,$(LC_SYNTH_DIR)/src,$(LC_RTL_LIST))
	$(LC_FLOW) WORK_HOME=$(LC_SYNTH_DIR) SRC_ROOT=$(LC_SYNTH_DIR)/src LC_SIZE=$(LC_SYNTH_SIZE) synth
	$(call lc_macro_count,$(LC_SYNTH_DIR),$(LC_SYNTH_SIZE))
	RZ_STAGE=synth $(LC_FLOW) WORK_HOME=$(LC_SYNTH_DIR) SRC_ROOT=$(LC_SYNTH_DIR)/src \
	  LC_SIZE=$(LC_SYNTH_SIZE) run RUN_SCRIPT=$(SYN_DIR)/report.tcl RUN_LOG_NAME_STEM=rz_report

# -----------------------------------------------------------------------------
# Each unit on its own, at the slow corner
# -----------------------------------------------------------------------------
# As synth-units does for the scheduler, paths that cross a unit boundary are
# cut there and see the SDC's I/O budget instead. Under make -j the units run
# side by side, each in its own work folder.
LC_UNITS     ?= rz_lc_admit rz_lc_buffer rz_lc_queue rz_lc_dequeue rz_lc_report rz_lc_regs
LC_UNITS_SRC  = $(LC_SYNTH_DIR)_units/src

synth-lc-snapshot:
	$(call snapshot,$(LC_UNITS_SRC),$(LC_RTL_LIST))

lc-unit-%: synth-lc-snapshot
	$(LC_FLOW) WORK_HOME=$(LC_SYNTH_DIR)_$* SRC_ROOT=$(LC_UNITS_SRC) \
	  LC_SIZE=$(LC_SYNTH_SIZE) LC_TOP=$* synth
	RZ_STAGE=synth $(LC_FLOW) WORK_HOME=$(LC_SYNTH_DIR)_$* SRC_ROOT=$(LC_UNITS_SRC) \
	  LC_SIZE=$(LC_SYNTH_SIZE) LC_TOP=$* run RUN_SCRIPT=$(SYN_DIR)/report.tcl \
	  RUN_LOG_NAME_STEM=rz_report

synth-lc-units: $(addprefix lc-unit-,$(LC_UNITS))

# -----------------------------------------------------------------------------
# Whole-design timing over timing models of the units
# -----------------------------------------------------------------------------
# As synth does for the scheduler: each unit of LC_UNITS is synthesized as in
# synth-lc-units, OpenSTA writes a Liberty timing model of it, and the top,
# read against empty copies of the units, is timed with the models in their
# place. Every path between units is timed, also through a unit.
LC_TOP_DIR   = $(LC_SYNTH_DIR)_top
LC_MODEL_LOCK = $(LC_SYNTH_DIR)_units/model.lock
LC_TOP_PARAMS = $(filter -G%,$(shell cat $(REPO_DIR)/rtl/rz_lc_$(LC_SYNTH_SIZE).f))
LC_TOP_YOSYS  = read_slang $(LC_TOP_PARAMS) -f $(LC_TOP_DIR)/stubs/stubs.f --top rz_lc_top \
                --keep-hierarchy; hierarchy -top rz_lc_top; \
                $(foreach unit,$(LC_UNITS),rename $(unit)$$rz_lc_top.$(unit:rz_lc_%=u_%) $(unit); \
                chtype -set $(unit) rz_lc_top/$(unit:rz_lc_%=u_%); blackbox $(unit);) \
                opt_clean; select rz_lc_top; write_verilog -noattr -noexpr -selected \
                $(LC_TOP_DIR)/rz_lc_top.v

lc-model-%: lc-unit-%
	flock $(LC_MODEL_LOCK) $(LC_FLOW) WORK_HOME=$(LC_SYNTH_DIR)_$* SRC_ROOT=$(LC_UNITS_SRC) \
	  LC_SIZE=$(LC_SYNTH_SIZE) LC_TOP=$* run RUN_SCRIPT=$(SYN_DIR)/unit_model.tcl \
	  RUN_LOG_NAME_STEM=rz_model

synth-lc-top: $(addprefix lc-model-,$(LC_UNITS))
	mkdir -p $(LC_TOP_DIR)
	cd $(LC_UNITS_SRC) && python3 $(SYN_DIR)/unit_stubs.py --files rtl/rz_lc_files.f \
	  --top rtl/rz_lc_top.sv --out $(LC_TOP_DIR)/stubs $(LC_UNITS)
	cd $(LC_UNITS_SRC) && yosys -q -l $(LC_TOP_DIR)/yosys.log -p '$(LC_TOP_YOSYS)'
	RZ_LIBS="$(foreach unit,$(LC_UNITS),$(LC_SYNTH_DIR)_$(unit)/results/asap7/$(unit)_$(LC_SYNTH_SIZE)/base/$(unit)_WC.lib)" \
	RZ_NETLIST=$(LC_TOP_DIR)/rz_lc_top.v RZ_SDC=$(SYN_DIR)/constraints.sdc \
	RZ_REPORT=$(LC_TOP_DIR)/rz_lc_top_timing.txt RZ_TOP=rz_lc_top \
	RZ_UNITS="$(foreach unit,$(LC_UNITS),$(unit:rz_lc_%=u_%))" \
	  sta -no_init -exit $(SYN_DIR)/top_timing.tcl > $(LC_TOP_DIR)/sta.log 2>&1 \
	  || { tail -20 $(LC_TOP_DIR)/sta.log; exit 1; }
	cat $(LC_TOP_DIR)/rz_lc_top_timing.txt

# -----------------------------------------------------------------------------
# Layout at reduced size with the RAM macros, both corners
# -----------------------------------------------------------------------------
# The small build synthesizes to about 110,000 cells, past the limit of 40,000
# above which a design is laid out at reduced size, so the layout build keeps
# the small build's RAMs and buffer depth with 4 outputs, 4 classes and 2
# sources.
pnr-lc:
	$(call snapshot,$(LC_PNR_DIR)/src,$(LC_RTL_LIST))
	$(LC_FLOW) WORK_HOME=$(LC_PNR_DIR) SRC_ROOT=$(LC_PNR_DIR)/src LC_SIZE=$(LC_PNR_SIZE) $(LC_PNR_STEP)
	$(call lc_macro_count,$(LC_PNR_DIR),$(LC_PNR_SIZE))
	RZ_STAGE=$(LC_PNR_STEP) $(LC_FLOW) WORK_HOME=$(LC_PNR_DIR) SRC_ROOT=$(LC_PNR_DIR)/src \
	  LC_SIZE=$(LC_PNR_SIZE) run RUN_SCRIPT=$(SYN_DIR)/report.tcl RUN_LOG_NAME_STEM=rz_report
