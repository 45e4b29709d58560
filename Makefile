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

# Units whose own tests pass, so their mutants run
MUTANT_UNITS ?= ftq ren dec icache thr crit csr pred conv

include tools/tools.mk
include dv/progs.mk
include dv/sim.mk
include $(wildcard dv/unit/*/unit.mk)
include syn/syn.mk
include dv/formal/formal.mk

.PHONY: ci lint lint-verilator lint-slang elab test progs mutants clean

# The regression runs last, so its closing count is the last line printed
ci:
	$(MAKE) --no-print-directory lint elab mutants formal-sim
	$(MAKE) --no-print-directory test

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

ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS)

test:
	rm -rf $(addprefix $(TEST_OUT)/,$(ALL_TESTS))
	-$(MAKE) -k $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(ALL_TESTS)))
	$(PYTHON) dv/scripts/summarize.py $(TEST_OUT) dv/known_issues.txt $(ALL_TESTS)

mutants:
	$(PYTHON) dv/mutants/run.py $(MUTANT_UNITS)

# =============================================================================
# Predication sweeps and measurements
# =============================================================================

.PHONY: sweep measure-pred mutant-proofs

# The sweep points also run in the regression
sweep:
	rm -rf $(addprefix $(TEST_OUT)/,$(SWEEP_TESTS))
	-$(MAKE) -k $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(SWEEP_TESTS)))
	$(PYTHON) dv/scripts/summarize.py $(TEST_OUT) dv/known_issues.txt $(SWEEP_TESTS)

measure-pred:
	rm -rf $(addprefix $(TEST_OUT)/,$(PRED_MEASURE))
	-$(MAKE) -k $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(PRED_MEASURE)))
	$(PYTHON) dv/scripts/pred_measure.py $(TEST_OUT) $(PRED_MEASURE)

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
