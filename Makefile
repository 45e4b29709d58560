# =============================================================================
# Makefile : lint, elaboration and regression targets
# =============================================================================

ROOT    := $(abspath .)
BUILD   := $(ROOT)/build
TOP     := lv_fe_top
RTL_ROOT ?= $(ROOT)/rtl
TEST_OUT ?= $(BUILD)/tests
RTL_F   := $(RTL_ROOT)/lv_fe_top.f
INC     := $(RTL_ROOT)/include
MODELS  := $(wildcard $(ROOT)/dv/models/asap7/*.v)
PYTHON  ?= /usr/bin/python3

# Units whose mutants run, and how many mutants run at once
MUTANT_UNITS ?= ftq ren dec icache btb bpd itlb align thr crit csr pred conv
MUTANT_JOBS  ?= 1

include tools/tools.mk
include dv/progs.mk
include dv/sim.mk
include $(wildcard dv/unit/*/unit.mk)
include dv/coverage/coverage.mk
include syn/syn.mk
include syn/pnr.mk
include dv/formal/formal.mk

.PHONY: ci lint lint-verilator lint-slang elab test progs mutants checker-faults clean

# The checks and the regression share one pool of jobs, and the regression's
# closing count is the last line printed
CI_CHECKS := coverage formal mutants checker-faults lint-verilator lint-slang elab formal-sim \
             lint-uopc elab-uopc
CI_DONE   := $(BUILD)/ci

# Both make calls run in one shell, whose times(1) then holds the CPU time of
# every process of the run. The run, the build and each check leave a time
# file written like that of a test.
ci:
	rm -rf $(CI_DONE) $(addprefix $(TEST_OUT)/,$(ALL_TESTS))
	@mkdir -p $(CI_DONE)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k test-build; \
	{ echo "$$start $$(date +%s)"; times; } > $(CI_DONE)/test-build.time; \
	$(MAKE) --no-print-directory -k $(addprefix ci-,$(CI_CHECKS)) $(call test_results,$(TEST_ORDER)); \
	{ echo "$$start $$(date +%s)"; times; } > $(CI_DONE)/time
	@failed=0; \
	for check in $(CI_CHECKS); do \
	    test -f $(CI_DONE)/$$check || { echo "FAIL   $$check"; failed=1; }; \
	done; \
	$(PYTHON) dv/scripts/summarize.py --total $(CI_DONE)/time $(TEST_OUT) dv/known_issues.txt \
	    $(ALL_TESTS) && exit $$failed

.PHONY: $(addprefix ci-,$(CI_CHECKS))

$(addprefix ci-,$(CI_CHECKS)): ci-%:
	@mkdir -p $(CI_DONE)
	@start=$$(date +%s); $(MAKE) --no-print-directory $*; status=$$?; \
	{ echo "$$start $$(date +%s)"; times; } > $(CI_DONE)/$*.time; \
	test $$status -eq 0 && touch $(CI_DONE)/$*

# The mutant runs share the harness library and programs with the regression,
# so these are built before the first mutant starts
MUTANT_TESTS := $(shell awk -F'\t' '!/^\#/ { print $$8 }' dv/mutants/mutants.tsv; \
                        awk -F'\t' '!/^\#/ { print $$2 }' dv/mutants/added.tsv)
MUTANT_PROGS := $(sort $(filter $(PROG_TESTS),$(foreach t,$(MUTANT_TESTS),$(call test_prog,$(t)))))

# Likewise for the planted faults of the bound checkers
FAULT_TESTS := $(shell awk -F'\t' '!/^\#/ { print $$9 }' dv/checkers/faults.tsv)
FAULT_PROGS := $(sort $(filter $(PROG_TESTS),$(foreach t,$(FAULT_TESTS),$(call test_prog,$(t)))))

ci-checker-faults: $(HARNESS_LIB).so $(foreach p,$(FAULT_PROGS),$(PROGS_DIR)/$(p).elf $(PROGS_DIR)/$(p).spike.log)

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -I$(INC) rtl/lint/waivers.vlt -F $(RTL_F) \
	    $(MODELS) --top-module $(TOP)

lint-slang:
	slang -q -I $(INC) -F $(RTL_F) $(MODELS) --top $(TOP)

# =============================================================================
# Elaboration by the synthesis front end
# =============================================================================

elab:
	mkdir -p $(BUILD)/elab
	$(ELAB) --top $(TOP) $(ELAB_FLAGS) $(addprefix $(ELAB_TRUSTED) ,$(MODELS)) \
	    -I $(INC) -F $(RTL_F) > $(BUILD)/elab/elab.log 2>&1 \
	    || { cat $(BUILD)/elab/elab.log; exit 1; }
	@echo "elab: $(TOP) clean"

# =============================================================================
# Regression
# =============================================================================

ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS) $(MEASURE_TESTS)

# Runs start longest first by the CPU times in dv/scripts/test_cost.txt, so
# that a run on few cores does not end on one long test. The programs, Spike
# logs and harness are built first, because make starts a run whose inputs are
# ready ahead of one still waiting for its program.
TEST_COST    := $(ROOT)/dv/scripts/test_cost.txt
TEST_ORDER    = $(shell $(PYTHON) dv/scripts/test_times.py order $(TEST_COST) $(ALL_TESTS))
TEST_BUILD   := $(PROG_ELFS) $(PROG_LOGS) $(HARNESS_LIB).so $(BE_SELFTEST) $(TLM_SELFTEST)
test_results  = $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(1)))

.PHONY: test-build

test-build: $(TEST_BUILD)

test:
	rm -rf $(addprefix $(TEST_OUT)/,$(ALL_TESTS))
	-$(MAKE) -k test-build
	-$(MAKE) -k $(call test_results,$(TEST_ORDER))
	$(PYTHON) dv/scripts/summarize.py $(TEST_OUT) dv/known_issues.txt $(ALL_TESTS)

mutants: $(HARNESS_LIB).so $(BPD_UNIT_LIB).so $(foreach p,$(MUTANT_PROGS),$(PROGS_DIR)/$(p).elf $(PROGS_DIR)/$(p).spike.log)
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) $(MUTANT_UNITS)

checker-faults:
	$(PYTHON) dv/checkers/faults.py

# =============================================================================
# Predication sweeps and measurements
# =============================================================================

.PHONY: sweep measure-pred measure-bp mutant-proofs

# The sweep points also run in the regression
sweep:
	rm -rf $(addprefix $(TEST_OUT)/,$(SWEEP_TESTS) $(SWEEP_SHIPPED))
	-$(MAKE) -k $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(SWEEP_TESTS) $(SWEEP_SHIPPED)))
	$(PYTHON) dv/scripts/summarize.py $(TEST_OUT) dv/known_issues.txt $(SWEEP_TESTS) $(SWEEP_SHIPPED)

measure-pred:
	rm -rf $(addprefix $(TEST_OUT)/,$(MEASURE_TESTS))
	-$(MAKE) -k $(call test_results,$(PRED_CHECKS))
	@cat $(addsuffix /sim.log,$(addprefix $(TEST_OUT)/,$(PRED_CHECKS))) 2>/dev/null | grep '^MEASURE' || true
	$(PYTHON) dv/scripts/summarize.py $(TEST_OUT) dv/known_issues.txt $(MEASURE_TESTS)

# Direction mispredictions of the two accuracy kernels by branch and cause
measure-bp:
	rm -rf $(addprefix $(TEST_OUT)/,$(BP_CAUSE_TESTS))
	-$(MAKE) -k $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(BP_CAUSE_TESTS)))
	@$(foreach p,$(BP_CAUSE_PROGS),echo "$(p)"; \
	    $(PYTHON) dv/scripts/bp_causes.py $(TEST_OUT)/$(p)_causes/sim.log $(BP_WARMUP_$(p));)

# Causes of the flushes that predication leaves on kern_hammock, outside CI
.PHONY: flush-causes
flush-causes:
	rm -rf $(addprefix $(TEST_OUT)/,$(CAUSE_TESTS))
	-$(MAKE) -k $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(CAUSE_TESTS)))
	$(PYTHON) dv/scripts/flush_causes.py $(addprefix $(TEST_OUT)/,$(addsuffix /sim.log,$(CAUSE_TESTS))) \
	    $(HAMMOCK_WARMUP) $(CAUSE_EPOCH)

clean:
	rm -rf $(BUILD)/tests $(BUILD)/elab $(BUILD)/progs

# Equivalence proofs of every mutant in dv/mutants/proofs.tsv, outside CI
mutant-proofs:
	$(PYTHON) dv/mutants/prove.py
