# =============================================================================
# Makefile : lint, elaboration, tests, formal, mutants, synthesis
# =============================================================================

BUILD     ?= build
PYTHON    ?= python3
VERILATOR ?= verilator
JOBS      ?= 4

export TMPDIR := /tmp

RTL_F    := rtl/rz_files.f
ASSERT_F := rtl/rz_assert.f
RTL_SRC  := $(shell cat $(RTL_F) $(ASSERT_F))

BUILDS   := large small formal
N_large  := 64
N_small  := 16
N_formal := 4

VL_SIM_FLAGS := --binary --timing --assert -j $(JOBS) -O2 \
                -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique \
                -CFLAGS "-O1 -fno-var-tracking" -LDFLAGS -lm

.PHONY: all ci lint elab test test-unit test-top test-sw test-long coverage formal mutants \
        synth synth-units pnr gate clean

all: lint elab test

# What continuous integration runs
ci: lint elab test coverage formal mutants

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))
	@echo "lint: all builds clean"

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall -f rtl/rz_$*.f rtl/lint/waivers.vlt --top-module rz_top
	$(VERILATOR) --lint-only -Wall -f rtl/rz_$*.f -f $(ASSERT_F) rtl/lint/waivers.vlt --top-module rz_top

# slang runs with its default warning set, every warning an error
lint-slang-%:
	slang --error-limit=50 -Werror -f rtl/rz_$*.f --top rz_top
	slang --error-limit=50 -Werror -f rtl/rz_$*.f -f $(ASSERT_F) --top rz_top

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# The N x N loops of the large build exceed read_slang's default unroll limit
SLANG_UNROLL := --unroll-limit 1000000

# The large build needs over 14 GB and 20 minutes to elaborate, so CI
# elaborates the small and formal builds, which hold every unit, and
# elab-large runs before a release.
ELAB_BUILDS := small formal

elab: $(foreach b,$(ELAB_BUILDS),elab-$(b))
	@echo "elab: small and formal builds clean"

elab-%:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -p "read_slang $(SLANG_UNROLL) -f rtl/rz_$*.f --top rz_top; \
	  script syn/elab_checks.ys"

# -----------------------------------------------------------------------------
# Tests and coverage
# -----------------------------------------------------------------------------
TEST_LISTS := --list dv/tests/cases/unit_tests.txt --list dv/tests/cases/top_tests.txt

# The builds below N = 64 are instrumented, and coverage merges their data
test: test-sw
	$(PYTHON) dv/scripts/run_tests.py --coverage --build $(BUILD) --jobs $(JOBS) $(TEST_LISTS)
	$(PYTHON) dv/model/check_half_max.py $(GREEDY_TRACES)
	$(PYTHON) dv/model/check_half_max.py --random 300 --ports 16 --seed half_max_random
	$(PYTHON) dv/model/polling.py --ports 16 --guard 10 --load 0.9 \
	  --cells $(BUILD)/runs/top_async_mean_delay_n16_amber_fox/cells.log
	@echo "test: all suites passed"

GREEDY_TRACES := $(foreach r,greedy_basic_n16_amber_fox greedy_basic_n16_cobalt_heron \
                   greedy_equal_weights_n16_amber_fox greedy_age_n16_quiet_river, \
                   $(BUILD)/runs/top_$(r)/trace.log)

test-sw:
	$(PYTHON) dv/scripts/check_header.py rtl/rz_pkg.sv sw/rz_regs.h
	$(PYTHON) -m pytest -q dv/model

test-unit:
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) \
	  --list dv/tests/cases/unit_tests.txt

test-top:
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) \
	  --list dv/tests/cases/top_tests.txt

# Merges the coverage data written by make test
coverage: test
	$(PYTHON) dv/scripts/coverage.py --build $(BUILD) $(TEST_LISTS)

# Long large-build runs, before a release
test-long:
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) \
	  --list dv/tests/cases/long_tests.txt

# -----------------------------------------------------------------------------
# Formal and mutants
# -----------------------------------------------------------------------------
formal:
	$(MAKE) -C dv/formal BUILD=$(abspath $(BUILD))/formal

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS) \
	  --table dv/mutants/mutants.tsv

# -----------------------------------------------------------------------------
# Synthesis and layout
# -----------------------------------------------------------------------------
SYN_N_PORTS ?= 64

synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/syn N_PORTS=$(SYN_N_PORTS)

synth-units:
	$(MAKE) -C syn synth-units BUILD=$(abspath $(BUILD))/syn N_PORTS=$(SYN_N_PORTS)

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/pnr

# -----------------------------------------------------------------------------
# Gate-level simulation, before a release
# -----------------------------------------------------------------------------
# The synthesized N = 4 netlist of make pnr is simulated with the ASAP7 cell
# models found through FLOW_HOME. GATE_NETLIST may name another N = 4 netlist.
GATE_N_PORTS ?= 4
GATE_NETLIST ?= $(abspath $(BUILD))/pnr/n$(GATE_N_PORTS)/results/asap7/rz_n$(GATE_N_PORTS)/base/1_2_yosys.v
GATE_TEST    ?= greedy_basic
GATE_SEED    ?= amber_fox
GATE_RESETS  ?= 1 8
GATE_DIR     := $(abspath $(BUILD))/gate

# The netlist's rz_top has N_PORTS folded in, so the testbench's parameter
# override matches nothing, and cell timing is not simulated. GATE_LEVEL drops
# the testbench monitors that read unit interfaces inside rz_top.
VL_GATE_FLAGS := $(VL_SIM_FLAGS) --unroll-count 8 -Wno-PINNOTFOUND -Wno-SPECIFYIGN \
                 +define+GATE_LEVEL

gate:
	@test -n "$(FLOW_HOME)" || { echo "gate: FAIL, FLOW_HOME is not set"; exit 1; }
	@test -f "$(GATE_NETLIST)" || { echo "gate: FAIL, no netlist at $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(GATE_DIR)/reset $(GATE_DIR)/top/run
	iverilog -g2012 -s tb_rz_gate_reset -o $(GATE_DIR)/reset/tb_rz_gate_reset.vvp \
	  -c dv/gate/cells.f $(GATE_NETLIST) dv/gate/tb_rz_gate_reset.sv
	$(VERILATOR) $(VL_GATE_FLAGS) -f dv/tb/files.f -f dv/gate/cells.f $(GATE_NETLIST) \
	  --top-module tb_rz_top -GN_PORTS=$(GATE_N_PORTS) --Mdir $(GATE_DIR)/top -o tb_rz_top \
	  > $(GATE_DIR)/top/build.log 2>&1 || { echo "gate: FAIL, see $(GATE_DIR)/top/build.log"; exit 1; }
	@failed=0; \
	for cycles in $(GATE_RESETS); do \
	  for data in zero unknown; do \
	    log=$(GATE_DIR)/reset/reset_$${cycles}_$${data}.log; \
	    flag=; if [ $$data = unknown ]; then flag=+UNKNOWN_DATA; fi; \
	    if vvp -n $(GATE_DIR)/reset/tb_rz_gate_reset.vvp +RESET_CYCLES=$$cycles $$flag \
	         > $$log 2>&1 && grep -q "TEST PASSED" $$log; then \
	      echo "pass  reset of $$cycles cycle(s), $$data idle data"; \
	    else \
	      echo "FAIL  reset of $$cycles cycle(s), $$data idle data, see $$log"; failed=1; \
	    fi; \
	  done; \
	done; \
	run=$(GATE_DIR)/top/run; \
	if (cd $$run && $(GATE_DIR)/top/tb_rz_top +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) > sim.log 2>&1) \
	     && grep -q "TEST PASSED" $$run/sim.log \
	     && $(PYTHON) dv/model/check_trace.py $$run/trace.log > $$run/model_check.log 2>&1; then \
	  echo "pass  $(GATE_TEST) $(GATE_SEED) and the reference model's trace check"; \
	else \
	  echo "FAIL  $(GATE_TEST) $(GATE_SEED), see $$run"; failed=1; \
	fi; \
	exit $$failed

clean:
	rm -rf $(BUILD)
