# =============================================================================
# Makefile : lint, elaboration, tests, formal, mutants, synthesis
# =============================================================================

BUILD     ?= build
PYTHON    ?= python3
VERILATOR ?= verilator
JOBS      ?= 4

export TMPDIR := /tmp

# Verilator's C++ compile goes through ccache, with the cache in the build
# folder. Paths below the repository are hashed relative to it, so a mutant
# copy reuses the objects of every file its mutation leaves unchanged, and the
# generated files include their precompiled header, which ccache accepts only
# with these sloppiness settings.
export OBJCACHE          := ccache
export CCACHE_DIR        := $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR    := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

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
        mutant-proofs \
        synth synth-units pnr gate clean

all: lint elab test

# -----------------------------------------------------------------------------
# Parts
# -----------------------------------------------------------------------------
# Each check is a part that writes its own log and prints one line. A part
# records its verdict and succeeds, so that a failure never stops the parts
# running beside it. The aggregate targets read the verdicts back, print the
# log of every failed part and fail. A part that left no verdict has failed.
PART_DIR := $(BUILD)/parts

# $(call part,name,command)
# The verdict file holds the part's seconds and the processor seconds of its
# processes. The shell's times builtin gives them, and it is redirected to a
# file because in a pipe it would run in a subshell without those children.
define part
@mkdir -p $(PART_DIR); rm -f $(PART_DIR)/$(1).pass $(PART_DIR)/$(1).fail; \
start=$$(date +%s); \
if ( $(2) ) > $(PART_DIR)/$(1).log 2>&1; then verdict=pass; else verdict=fail; fi; \
seconds=$$(( $$(date +%s) - start )); \
times > $(PART_DIR)/$(1).times; \
processor=$$(awk 'END { split($$1, u, /[ms]/); split($$2, s, /[ms]/); \
  printf "%.0f", 60 * (u[1] + s[1]) + u[2] + s[2] }' $(PART_DIR)/$(1).times); \
echo $$seconds $$processor > $(PART_DIR)/$(1).$$verdict; \
printf '%-32s %-4s %6s s %6s s processor\n' $(1) $$verdict $$seconds $$processor
endef

# $(call verdicts,parts): table, logs of the failed parts, closing count
define verdicts
@passed=0; failed=0; \
printf '%-32s %-7s %7s %9s  %s\n' part verdict seconds processor "last line of the log"; \
for name in $(1); do \
  last=$$(tail -n 1 $(PART_DIR)/$$name.log 2>/dev/null | cut -c 1-100); \
  if [ -f $(PART_DIR)/$$name.pass ]; then \
    verdict=pass; times=$$(cat $(PART_DIR)/$$name.pass); passed=$$((passed + 1)); \
  else \
    verdict=FAILED; times=$$(cat $(PART_DIR)/$$name.fail 2>/dev/null || echo - -); \
    failed=$$((failed + 1)); \
  fi; \
  printf '%-32s %-7s %7s %9s  %s\n' $$name $$verdict $$times "$$last"; \
done; \
for name in $(1); do \
  if [ ! -f $(PART_DIR)/$$name.pass ]; then \
    echo "===== $$name failed, its log $(PART_DIR)/$$name.log follows"; \
    cat $(PART_DIR)/$$name.log 2>/dev/null || echo "no log, the part did not run"; \
  fi; \
done; \
echo "$$passed passed, $$failed failed"; \
test $$failed = 0
endef

# -----------------------------------------------------------------------------
# Generated rules
# -----------------------------------------------------------------------------
# One rule per simulation build, test run and mutant, written from the test
# lists and the mutant table, so that new rows need no edit here.
TEST_LIST_FILES := dv/tests/cases/unit_tests.txt dv/tests/cases/top_tests.txt \
                   $(wildcard dv/tests/cases/lc_tests.txt)
TEST_LISTS      := $(addprefix --list ,$(TEST_LIST_FILES))
MUTANT_TABLE    := dv/mutants/mutants.tsv

RUN_TESTS   := $(PYTHON) dv/scripts/run_tests.py --coverage --build $(BUILD) --jobs $(JOBS) \
               $(TEST_LISTS)
RUN_MUTANTS := $(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS) \
               --table $(MUTANT_TABLE)

RULES_DIR := $(BUILD)/rules

ifneq ($(filter-out clean,$(or $(MAKECMDGOALS),all)),)
include $(RULES_DIR)/tests.mk $(RULES_DIR)/mutants.mk
endif

# The rules are written afresh on every call and replace the file only when
# they differ, so that make restarts only after a change
$(RULES_DIR)/tests.mk: FORCE
	@mkdir -p $(@D)
	@$(RUN_TESTS) --makefile $@

$(RULES_DIR)/mutants.mk: FORCE
	@mkdir -p $(@D)
	@$(RUN_MUTANTS) --makefile $@

FORCE:

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
LINT_PARTS     := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-verilator-$(b)-checkers \
                    lint-slang-$(b) lint-slang-$(b)-checkers) \
                  $(foreach b,$(BUILDS),lint-verilator-lc-$(b) lint-verilator-lc-$(b)-checkers \
                    lint-slang-lc-$(b) lint-slang-lc-$(b)-checkers)
ELAB_BUILDS    := small formal
ELAB_PARTS     := $(foreach b,$(ELAB_BUILDS),elab-$(b) elab-lc-$(b))
TEST_PARTS     := test-header test-lc-header test-model test-runs test-half-max-traces \
                  test-half-max-random test-polling
COVERAGE_PARTS := coverage-merge coverage-lc
FORMAL_PARTS   := formal-proofs
MUTANT_PARTS   := mutant-report mutant-equivalence
CI_PARTS        = $(LINT_PARTS) $(ELAB_PARTS) $(TEST_PARTS) $(COVERAGE_PARTS) $(FORMAL_PARTS) \
                  $(MUTANT_PARTS)

.PHONY: test-large test-header test-lc-header test-model test-runs test-half-max-traces test-half-max-random \
        test-polling coverage-merge coverage-lc formal-proofs mutant-report mutant-equivalence

# Make starts the prerequisites in this order as job slots free. The N = 64
# chain, the equivalence proofs, the formal runs and the first mutant row of
# each test come first, so that the jobs left for the end are test runs and
# the later mutant rows, which are short.
ci: test-large mutant-equivalence formal-proofs $(MUTANT_RUNS) $(TEST_BUILDS_SMALL) $(CI_PARTS)
	$(call verdicts,$(CI_PARTS))

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(LINT_PARTS)
	$(call verdicts,$(LINT_PARTS))

checkers_f = $(if $(filter %-checkers,$1),-f $(ASSERT_F))
build_f    = rtl/rz_$(patsubst %-checkers,%,$1).f

# Verilator runs its whole optimizing pipeline under --lint-only. The passes
# switched off here only rewrite the model for the C++ output, and lint gives
# the same warnings without them. Gate optimization stays on, because without
# it (or at -O0) lint reports combinational loops that the build does not see.
VL_LINT_FLAGS := --lint-only -Wall -fno-dfg -fno-localize -fno-subst -fno-combine \
                 -fno-func-opt -fno-life-post -fno-merge-cond -fno-reloop -fno-expand

lint-verilator-%:
	$(call part,$@,$(VERILATOR) $(VL_LINT_FLAGS) -f $(call build_f,$*) $(call checkers_f,$*) \
	  rtl/lint/waivers.vlt --top-module rz_top)

# slang runs with its default warning set, every warning an error
lint-slang-%:
	$(call part,$@,slang --error-limit=50 -Werror -f $(call build_f,$*) $(call checkers_f,$*) \
	  --top rz_top)

# Line-card manager
LC_ASSERT_F   := rtl/rz_lc_assert.f
lc_checkers_f = $(if $(filter %-checkers,$1),-f $(LC_ASSERT_F))
lc_build_f    = rtl/rz_lc_$(patsubst %-checkers,%,$1).f

lint-verilator-lc-%:
	$(call part,$@,$(VERILATOR) $(VL_LINT_FLAGS) -f $(call lc_build_f,$*) \
	  $(call lc_checkers_f,$*) rtl/lint/lc_waivers.vlt --top-module rz_lc_top)

lint-slang-lc-%:
	$(call part,$@,slang --error-limit=50 -Werror -f $(call lc_build_f,$*) \
	  $(call lc_checkers_f,$*) --top rz_lc_top)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# The N x N loops of the large build exceed read_slang's default unroll limit
SLANG_UNROLL := --unroll-limit 1000000

# The scheduler's large build needs about 16 GB and 20 minutes to
# elaborate, so CI elaborates the small and formal builds, which hold every
# unit, and elab-large runs before a release.

elab: $(ELAB_PARTS)
	$(call verdicts,$(ELAB_PARTS))

# Large builds of both blocks
ELAB_LARGE_PARTS := elab-scheduler-large elab-lc-large

.PHONY: elab-large elab-scheduler-large

elab-large: $(ELAB_LARGE_PARTS)
	$(call verdicts,$(ELAB_LARGE_PARTS))

elab-scheduler-large:
	@mkdir -p $(BUILD)/elab
	$(call part,$@,yosys -q -l $(BUILD)/elab/large.log -p "read_slang $(SLANG_UNROLL) \
	  -f rtl/rz_large.f --top rz_top; script syn/elab_checks.ys")

elab-%:
	@mkdir -p $(BUILD)/elab
	$(call part,$@,yosys -q -l $(BUILD)/elab/$*.log -p "read_slang $(SLANG_UNROLL) \
	  -f rtl/rz_$*.f --top rz_top; script syn/elab_checks.ys")

elab-lc-%:
	@mkdir -p $(BUILD)/elab
	$(call part,$@,yosys -q -l $(BUILD)/elab/lc-$*.log -p "read_slang $(SLANG_UNROLL) \
	  -f rtl/rz_lc_$*.f --top rz_lc_top; script syn/elab_checks.ys")

# -----------------------------------------------------------------------------
# Tests and coverage
# -----------------------------------------------------------------------------
# The builds below N = 64 are instrumented, and coverage merges their data.
# Every testbench is built once per size, and every test runs on that build.
test: $(TEST_PARTS)
	$(call verdicts,$(TEST_PARTS))

test-sw: test-header test-lc-header test-model
	$(call verdicts,test-header test-lc-header test-model)

test-header:
	$(call part,$@,$(PYTHON) dv/scripts/check_header.py rtl/rz_pkg.sv sw/rz_regs.h)

test-lc-header:
	$(call part,$@,$(PYTHON) dv/scripts/check_lc_header.py rtl/rz_lc_pkg.sv sw/rz_lc_regs.h)

test-model:
	$(call part,$@,$(PYTHON) -m pytest -q dv/model)

test-runs: test-large $(TEST_RUNS_SMALL)
	$(call part,$@,$(RUN_TESTS) --report)

# The N = 64 chain runs in a make of its own. A make starts a target only
# when its walk of the graph reaches it, and the walk stops at each job until
# a slot is free, so N = 64 runs that became ready behind the mutants would
# wait for every mutant to start. The inner make walks only this chain and
# takes its slots from the same jobserver.
test-large:
	$(if $(TEST_RUNS_LARGE),+@$(MAKE) --no-print-directory $(TEST_RUNS_LARGE),@:)

GREEDY_RUNS := $(addprefix run-top_,greedy_basic_n16_amber_fox greedy_basic_n16_cobalt_heron \
                 greedy_equal_weights_n16_amber_fox greedy_age_n16_quiet_river)
POLLING_RUN := run-top_async_mean_delay_n16_amber_fox

test-half-max-traces: $(GREEDY_RUNS)
	$(call part,$@,$(PYTHON) dv/model/check_half_max.py \
	  $(patsubst run-%,$(BUILD)/runs/%/trace.log,$(GREEDY_RUNS)))

test-half-max-random:
	$(call part,$@,$(PYTHON) dv/model/check_half_max.py --random 300 --ports 16 \
	  --seed half_max_random)

test-polling: $(POLLING_RUN)
	$(call part,$@,$(PYTHON) dv/model/polling.py --ports 16 --guard 10 --load 0.9 \
	  --cells $(patsubst run-%,$(BUILD)/runs/%/cells.log,$(POLLING_RUN)))

test-unit:
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) \
	  --list dv/tests/cases/unit_tests.txt

test-top:
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) \
	  --list dv/tests/cases/top_tests.txt

# Starts when the instrumented runs are done, beside the N = 64 runs
coverage: $(COVERAGE_PARTS)
	$(call verdicts,$(COVERAGE_PARTS))

coverage-merge: $(TEST_RUNS_COVERED)
	$(call part,$@,$(PYTHON) dv/scripts/coverage.py --build $(BUILD) --block scheduler \
	  $(TEST_LISTS))

coverage-lc: $(TEST_RUNS_LC)
	$(call part,$@,$(PYTHON) dv/scripts/coverage.py --build $(BUILD) --block line-card \
	  $(TEST_LISTS))

# Long large-build runs, before a release
test-long:
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) \
	  --list dv/tests/cases/long_tests.txt

# -----------------------------------------------------------------------------
# Formal and mutants
# -----------------------------------------------------------------------------
# Under make -j the proof runs take their slots from the same jobserver
formal: $(FORMAL_PARTS)
	$(call verdicts,$(FORMAL_PARTS))

formal-proofs:
	+$(call part,$@,$(MAKE) --no-print-directory -C dv/formal BUILD=$(abspath $(BUILD))/formal)

mutants: $(MUTANT_PARTS)
	$(call verdicts,$(MUTANT_PARTS))

mutant-report: $(MUTANT_RUNS)
	$(call part,$@,$(RUN_MUTANTS) --report)

# Equivalence proofs of the waived rows at N = 4
mutant-proofs: mutant-equivalence
	$(call verdicts,mutant-equivalence)

mutant-equivalence:
	$(call part,$@,$(PYTHON) dv/mutants/prove_mutants.py --build $(BUILD)/mutant_proofs \
	  --jobs $(JOBS) --table dv/mutants/mutants.tsv)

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

# Line-card manager: the large build synthesized and timed whole, unit by unit,
# or as a top over unit timing models, and the layout build laid out with its
# RAM macros
.PHONY: synth-lc synth-lc-units synth-lc-top pnr-lc

synth-lc:
	$(MAKE) -C syn synth-lc BUILD=$(abspath $(BUILD))/lcsyn

synth-lc-units:
	$(MAKE) -C syn synth-lc-units BUILD=$(abspath $(BUILD))/lcsyn

synth-lc-top:
	$(MAKE) -C syn synth-lc-top BUILD=$(abspath $(BUILD))/lcsyn

pnr-lc:
	$(MAKE) -C syn pnr-lc BUILD=$(abspath $(BUILD))/lcsyn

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

# The line-card manager's netlist of build GATE_LC_SIZE, synthesized by make
# pnr-lc, runs the same two checks, with macro models of dv/gate in place of
# the RAMs and dv/model/check_lc_trace.py as the trace check. Both testbenches
# take the build's parameters from the -G lines of its rtl/rz_lc_<size>.f.
GATE_LC_SIZE    ?= layout
GATE_LC_NETLIST ?= $(abspath $(BUILD))/lcsyn/$(GATE_LC_SIZE)_pnr/results/asap7/rz_lc_$(GATE_LC_SIZE)/base/1_2_yosys.v
GATE_LC_TEST    ?= same_queue_append_dequeue
GATE_LC_SEED    ?= amber_fox
GATE_LC_DIR     := $(abspath $(BUILD))/gate_lc_$(GATE_LC_SIZE)
GATE_LC_MODELS  := dv/gate/fakeram7_2048x39.sv dv/gate/fakeregfile_128x64.sv
GATE_LC_PARAMS   = $(filter -G%,$(shell cat rtl/rz_lc_$(GATE_LC_SIZE).f 2>/dev/null))

# The register file's Liberty file does not state the write mask's polarity.
# The runs take the manager's assumption of an active-high mask, which the
# README lists as a known issue.
GATE_LC_MACRO_ARGS := +FAKEREGFILE_WMASK=active_high

.PHONY: gate-lc

gate-lc:
	@test -n "$(FLOW_HOME)" || { echo "gate-lc: FAIL, FLOW_HOME is not set"; exit 1; }
	@test -f "$(GATE_LC_NETLIST)" || { echo "gate-lc: FAIL, no netlist at $(GATE_LC_NETLIST)"; exit 1; }
	@test -n "$(GATE_LC_PARAMS)" \
	  || { echo "gate-lc: FAIL, no -G parameters in rtl/rz_lc_$(GATE_LC_SIZE).f"; exit 1; }
	@mkdir -p $(GATE_LC_DIR)/reset $(GATE_LC_DIR)/top/run
	iverilog -g2012 -s tb_rz_lc_gate_reset -o $(GATE_LC_DIR)/reset/tb_rz_lc_gate_reset.vvp \
	  -DGATE_LEVEL $(patsubst -G%,-Ptb_rz_lc_gate_reset.%,$(GATE_LC_PARAMS)) \
	  -c dv/gate/cells.f $(GATE_LC_MODELS) $(GATE_LC_NETLIST) dv/gate/tb_rz_lc_gate_reset.sv
	$(VERILATOR) $(VL_GATE_FLAGS) rtl/rz_lc_pkg.sv -f dv/lc_tb/files.f -f dv/gate/cells.f \
	  $(GATE_LC_MODELS) $(GATE_LC_NETLIST) --top-module tb_rz_lc_top $(GATE_LC_PARAMS) \
	  --Mdir $(GATE_LC_DIR)/top -o tb_rz_lc_top > $(GATE_LC_DIR)/top/build.log 2>&1 \
	  || { echo "gate-lc: FAIL, see $(GATE_LC_DIR)/top/build.log"; exit 1; }
	@failed=0; \
	for cycles in $(GATE_RESETS); do \
	  for data in zero unknown; do \
	    log=$(GATE_LC_DIR)/reset/reset_$${cycles}_$${data}.log; \
	    flag=; if [ $$data = unknown ]; then flag=+UNKNOWN_DATA; fi; \
	    if vvp -n $(GATE_LC_DIR)/reset/tb_rz_lc_gate_reset.vvp +RESET_CYCLES=$$cycles $$flag \
	         $(GATE_LC_MACRO_ARGS) \
	         > $$log 2>&1 && grep -q "TEST PASSED" $$log; then \
	      echo "pass  reset of $$cycles cycle(s), $$data idle data"; \
	    else \
	      echo "FAIL  reset of $$cycles cycle(s), $$data idle data, see $$log"; failed=1; \
	    fi; \
	  done; \
	done; \
	run=$(GATE_LC_DIR)/top/run; \
	if (cd $$run && $(GATE_LC_DIR)/top/tb_rz_lc_top +TEST=$(GATE_LC_TEST) +SEED=$(GATE_LC_SEED) \
	      $(GATE_LC_MACRO_ARGS) \
	      > sim.log 2>&1) \
	     && grep -q "TEST PASSED" $$run/sim.log \
	     && $(PYTHON) dv/model/check_lc_trace.py $$run/trace.log > $$run/model_check.log 2>&1; then \
	  echo "pass  $(GATE_LC_TEST) $(GATE_LC_SEED) and the reference model's trace check"; \
	else \
	  echo "FAIL  $(GATE_LC_TEST) $(GATE_LC_SEED), see $$run"; failed=1; \
	fi; \
	exit $$failed

clean:
	rm -rf $(BUILD)
