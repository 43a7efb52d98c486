# =============================================================================
# Makefile : SymbiYosys proofs and cover traces at N = 4
# =============================================================================

ifndef BUILD
$(error BUILD must name an absolute build folder outside the repository)
endif

SBY  ?= sby
JOBS ?= 4

export TMPDIR := /tmp

# Line-card manager runs, longest first
LC_RUNS := lc_top.report_turnover \
           lc_top.cells \
           lc_top.counts \
           lc_top.turnover \
           lc_top.report \
           lc_top.pause

# Runs as group.task, longest first so that the parallel slots stay busy
RUNS := $(LC_RUNS) \
        reach.seq \
        progress.seq \
        sorter_order.main \
        greedy_maximal.main \
        voq_grant.main \
        flag_deadline.long \
        flag_deadline.shortest \
        seq_guard.main \
        flag_deadline.short \
        permutation.greedy \
        async_lock.main \
        progress.async \
        reach.greedy \
        permutation.async \
        permutation.iter \
        permutation.seq \
        reach.flag \
        reach.async \
        reach.iter \
        reach.voq \
        registers.apply \
        registers.status \
        registers.error_timing \
        registers.response \
        registers.counters \
        reach.sorter \
        reach.regs

# Runs that fail on a known issue of the design. They are run and reported,
# and only a run that cannot finish fails the target.
KNOWN :=
LC_KNOWN :=

KNOWN += $(LC_KNOWN)

# Runs read back by check
CHECK_RUNS  ?= $(RUNS)
CHECK_KNOWN ?= $(KNOWN)

# -----------------------------------------------------------------------------
# Top level
# -----------------------------------------------------------------------------
.PHONY: all lc runs check clean $(RUNS) $(KNOWN)

# Under the jobserver of a calling make the runs take its slots
PARALLEL := $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))

all:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory $(PARALLEL) runs
	@$(MAKE) --no-print-directory check

runs: $(RUNS) $(KNOWN)

# The line-card manager's runs alone
lc:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory $(PARALLEL) $(LC_RUNS) $(LC_KNOWN)
	@$(MAKE) --no-print-directory check CHECK_RUNS="$(LC_RUNS)" CHECK_KNOWN="$(LC_KNOWN)"

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# A run never stops the others. Its verdict is read back by check, so a
# crash, a timeout or a missing status file counts as a failure there.
group = $(word 1,$(subst ., ,$1))
task  = $(filter-out main,$(word 2,$(subst ., ,$1)))

$(RUNS) $(KNOWN):
	@rm -f $(BUILD)/$@.rc
	@echo "formal: $@ started"
	@$(SBY) -f -d $(BUILD)/$@ $(call group,$@).sby $(call task,$@) > $(BUILD)/$@.log 2>&1; \
	  echo $$? > $(BUILD)/$@.rc
	@echo "formal: $@ $$(cut -d' ' -f1 $(BUILD)/$@/status 2>/dev/null || echo ERROR)"

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
check:
	@failed=0; \
	printf '%-22s %-8s %s\n' run status seconds | tee $(BUILD)/summary.txt; \
	for run in $(CHECK_RUNS); do \
	  rc=$$(cat $(BUILD)/$$run.rc 2>/dev/null || echo none); \
	  status=$$(cut -d' ' -f1 $(BUILD)/$$run/status 2>/dev/null || echo MISSING); \
	  seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(BUILD)/$$run.log | tail -n 1); \
	  printf '%-22s %-8s %s\n' $$run $$status $$seconds | tee -a $(BUILD)/summary.txt; \
	  if [ "$$rc" != 0 ] || [ "$$status" != PASS ]; then failed=1; fi; \
	done; \
	for run in $(CHECK_KNOWN); do \
	  status=$$(cut -d' ' -f1 $(BUILD)/$$run/status 2>/dev/null || echo MISSING); \
	  seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(BUILD)/$$run.log | tail -n 1); \
	  printf '%-22s %-8s %s known issue\n' $$run $$status $$seconds | tee -a $(BUILD)/summary.txt; \
	  if [ "$$status" != FAIL ] && [ "$$status" != PASS ]; then failed=1; fi; \
	done; \
	if [ $$failed != 0 ]; then echo "formal: FAILED (logs in $(BUILD))"; exit 1; fi; \
	echo "formal: all proof runs passed, known issues as listed"

clean:
	rm -rf $(BUILD)
