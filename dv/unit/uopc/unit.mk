# =============================================================================
# unit.mk : lv_uopc unit targets
# =============================================================================

UOPC_UNIT_DIR := $(ROOT)/dv/unit/uopc
UOPC_UNIT_SV  := $(UOPC_UNIT_DIR)/uopc_model.sv $(ROOT)/dv/checkers/lv_uopc_chk.sv \
                 $(UOPC_UNIT_DIR)/tb_uopc.sv
UOPC_UNIT_RTL  = $(abspath $(addprefix $(abspath $(RTL_ROOT))/uopc/, \
                     $(shell sed -n '/^[^/].*\.v$$/p' $(abspath $(RTL_ROOT))/uopc/lv_uopc.f 2>/dev/null))) \
                 $(wildcard $(ROOT)/dv/models/asap7/*.v)
UNIT_TIMEOUT ?= 300

# Added to every test's seed, for a run on other seeds
UOPC_SEED_OFFSET ?= 0

# Test              mode   seed  cycles
UOPC_UNIT_CASES := unit_uopc_basic   basic  1     20000 \
                   unit_uopc_set     set    2     20000 \
                   unit_uopc_set2    set2   16    20000 \
                   unit_uopc_range   range  3     20000 \
                   unit_uopc_check   check  4     20000 \
                   unit_uopc_order   order  5     20000 \
                   unit_uopc_fix     fix    6     20000 \
                   unit_uopc_flush   flush  7     20000 \
                   unit_uopc_inval   inval  8     20000 \
                   unit_uopc_bq      bq     9     20000 \
                   unit_uopc_qfull   qfull  10    20000 \
                   unit_uopc_en      en     11    20000 \
                   unit_uopc_rst     rst    12    30000 \
                   unit_uopc_rinit   basic  13    10000 \
                   unit_uopc_rand1   rand   14    40000 \
                   unit_uopc_rand2   rand   15    40000 \
                   unit_uopc_grow    grow   17    20000

UOPC_ROWS := $(shell seq 1 4 $(words $(UOPC_UNIT_CASES)))
uopc_field = $(word $(2),$(wordlist $(1),$(words $(UOPC_UNIT_CASES)),$(UOPC_UNIT_CASES)))
$(foreach i,$(UOPC_ROWS),$(eval UOPC_MODE_$(word $(i),$(UOPC_UNIT_CASES))   := $(call uopc_field,$(i),2)) \
                         $(eval UOPC_SEED_$(word $(i),$(UOPC_UNIT_CASES))   := $(call uopc_field,$(i),3)) \
                         $(eval UOPC_CYCLES_$(word $(i),$(UOPC_UNIT_CASES)) := $(call uopc_field,$(i),4)))

# Random start state of the unit's own flops
UOPC_INIT_unit_uopc_rinit = $(subst lv_fe_top,lv_uopc,$(SIM_RANDOM_INIT))

# The tests join the suite once the unit's RTL is in the tree
ifneq ($(wildcard $(abspath $(RTL_ROOT))/uopc/lv_uopc.v),)
UOPC_UNIT_TESTS := $(foreach i,$(UOPC_ROWS),$(word $(i),$(UOPC_UNIT_CASES)))
UNIT_TESTS += $(UOPC_UNIT_TESTS)
endif

.PHONY: unit-uopc unit-uopc-cov

unit-uopc: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(UOPC_UNIT_TESTS)))

# A source file named in lv_uopc.f that is missing fails the test with its name
$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(UOPC_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(UOPC_UNIT_SV) $(wildcard $(UOPC_UNIT_RTL))
	@mkdir -p $(@D)
	@missing="$(filter-out $(wildcard $(UOPC_UNIT_RTL)),$(UOPC_UNIT_RTL))"; if [ -n "$$missing" ]; then \
	    echo "FAIL $*: missing source $$missing" > $@; cat $@; exit 1; fi
	@if [ "$*" = unit_uopc_rinit ] && [ -z "$(UOPC_INIT_$*)" ]; then \
	    echo "FAIL $*: no random-start option for the simulator" > $@; cat $@; exit 1; fi
	@seed=$$(( $(UOPC_SEED_$*) + $(UOPC_SEED_OFFSET) )); \
	cd $(@D) && timeout $(UNIT_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) $(UOPC_INIT_$*) \
	    -I$(abspath $(INC)) $(UOPC_UNIT_RTL) $(UOPC_UNIT_SV) $(SIM_TOP) tb $(SIM_SEED) $$seed \
	    +test=$* +mode=$(UOPC_MODE_$*) +seed=$$seed +cycles=$(UOPC_CYCLES_$*) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status

# =============================================================================
# Verilator build of the same testbench, for line and branch coverage
# =============================================================================

UOPC_VL_DIR := $(BUILD)/unit/vl_uopc

$(UOPC_VL_DIR)/Vtb: $(UOPC_UNIT_SV) $(UOPC_UNIT_RTL)
	@mkdir -p $(UOPC_VL_DIR)
	verilator --binary --timing --assert --coverage-line --coverage-user --timescale 1ns/1ps \
	    -Wno-fatal -Wno-lint -Wno-style --top-module tb -j 2 -I$(abspath $(INC)) \
	    $(UOPC_UNIT_RTL) $(UOPC_UNIT_SV) -Mdir $(UOPC_VL_DIR) -o Vtb > $(UOPC_VL_DIR)/build.log 2>&1 \
	    || { tail -20 $(UOPC_VL_DIR)/build.log; exit 1; }

unit-uopc-cov: $(UOPC_VL_DIR)/Vtb
	@$(foreach t,$(UOPC_UNIT_TESTS),$(UOPC_VL_DIR)/Vtb +test=$(t) +mode=$(UOPC_MODE_$(t)) \
	    +seed=$(UOPC_SEED_$(t)) +cycles=$(UOPC_CYCLES_$(t)) \
	    +verilator+coverage+file+$(UOPC_VL_DIR)/$(t).dat > $(UOPC_VL_DIR)/$(t).log 2>&1; \
	    grep -E "^(PASS|FAIL)" $(UOPC_VL_DIR)/$(t).log || echo "FAIL $(t): no verdict";)

# =============================================================================
# Lint and elaboration
# =============================================================================

UOPC_F        := $(ROOT)/rtl/uopc/lv_uopc.f
UOPC_CHK      := $(ROOT)/dv/checkers/lv_uopc_chk.sv
UOPC_LINT_DIR := $(BUILD)/lint/uopc

.PHONY: lint-uopc elab-uopc

lint-uopc:
	verilator --lint-only -Wall -I$(INC) $(ROOT)/rtl/lint/waivers.vlt -F $(UOPC_F) \
	    $(MODELS) --top-module lv_uopc
	slang -q -I $(INC) -F $(UOPC_F) $(MODELS) $(UOPC_CHK) --top lv_uopc
	@echo "lint-uopc: lv_uopc clean"

elab-uopc:
	@mkdir -p $(UOPC_LINT_DIR)
	$(ELAB) --top lv_uopc $(ELAB_FLAGS) $(addprefix $(ELAB_TRUSTED) ,$(MODELS)) \
	    -I $(INC) -F $(UOPC_F) > $(UOPC_LINT_DIR)/elab.log 2>&1 \
	    || { cat $(UOPC_LINT_DIR)/elab.log; exit 1; }
	@if grep -q "^Warning" $(UOPC_LINT_DIR)/elab.log; then cat $(UOPC_LINT_DIR)/elab.log; exit 1; fi
	@echo "elab-uopc: lv_uopc clean"
