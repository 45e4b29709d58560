# =============================================================================
# unit.mk : lv_ftq unit testbench runs
# =============================================================================

FTQ_UNIT_DIR := $(ROOT)/dv/unit/ftq
FTQ_UNIT_SV  := $(ROOT)/dv/checkers/lv_cq_chk.sv $(ROOT)/dv/checkers/lv_tq_chk.sv \
                $(ROOT)/dv/checkers/lv_rest_chk.sv $(FTQ_UNIT_DIR)/tb_ftq.sv
FTQ_UNIT_RTL  = $(wildcard $(abspath $(RTL_ROOT))/common/*.v) \
                $(wildcard $(abspath $(RTL_ROOT))/ftq/*.v) \
                $(wildcard $(ROOT)/dv/models/asap7/*.v)
UNIT_TIMEOUT ?= 300

# Test            mode   seed  cycles
FTQ_UNIT_CASES := unit_ftq_s1     s1     1     60000 \
                  unit_ftq_full   full   2     150000 \
                  unit_ftq_redir  redir  3     60000 \
                  unit_ftq_rst    rst    4     40000  \
                  unit_ftq_rinit  s1     5     30000 \
                  unit_ftq_guard  guard  6     60000

ftq_field = $(word $(2),$(wordlist $(1),$(words $(FTQ_UNIT_CASES)),$(FTQ_UNIT_CASES)))
FTQ_UNIT_TESTS := $(foreach i,1 5 9 13 17 21,$(word $(i),$(FTQ_UNIT_CASES)))
$(foreach i,1 5 9 13 17 21,$(eval FTQ_MODE_$(word $(i),$(FTQ_UNIT_CASES))   := $(call ftq_field,$(i),2)) \
                  $(eval FTQ_SEED_$(word $(i),$(FTQ_UNIT_CASES))   := $(call ftq_field,$(i),3)) \
                  $(eval FTQ_CYCLES_$(word $(i),$(FTQ_UNIT_CASES)) := $(call ftq_field,$(i),4)))

# Random start state of the FTQ's own flops and RAM models
FTQ_INIT_unit_ftq_rinit = $(subst lv_fe_top,lv_ftq,$(SIM_RANDOM_INIT))

UNIT_TESTS += $(FTQ_UNIT_TESTS)

.PHONY: unit-ftq unit-ftq-cov

unit-ftq: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(FTQ_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(FTQ_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(FTQ_UNIT_SV) $(FTQ_UNIT_RTL)
	@mkdir -p $(@D)
	@if [ "$*" = unit_ftq_rinit ] && [ -z "$(FTQ_INIT_$*)" ]; then \
	    echo "FAIL $*: no random-start option for the simulator" > $@; cat $@; exit 1; fi
	@cd $(@D) && timeout $(UNIT_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) $(FTQ_INIT_$*) \
	    -I$(abspath $(INC)) $(FTQ_UNIT_RTL) $(FTQ_UNIT_SV) $(SIM_TOP) tb $(SIM_SEED) $(FTQ_SEED_$*) \
	    +test=$* +mode=$(FTQ_MODE_$*) +seed=$(FTQ_SEED_$*) +cycles=$(FTQ_CYCLES_$*) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status

# =============================================================================
# Verilator build of the same testbench, for line and branch coverage
# =============================================================================

FTQ_VL_DIR := $(BUILD)/unit/vl_ftq

$(FTQ_VL_DIR)/Vtb: $(FTQ_UNIT_SV) $(FTQ_UNIT_RTL)
	@mkdir -p $(FTQ_VL_DIR)
	verilator --binary --timing --assert --coverage-line --timescale 1ns/1ps \
	    -Wno-fatal -Wno-lint -Wno-style --top-module tb -j 0 -I$(abspath $(INC)) \
	    $(FTQ_UNIT_RTL) $(FTQ_UNIT_SV) -Mdir $(FTQ_VL_DIR) -o Vtb > $(FTQ_VL_DIR)/build.log 2>&1 \
	    || { tail -20 $(FTQ_VL_DIR)/build.log; exit 1; }

unit-ftq-cov: $(FTQ_VL_DIR)/Vtb
	@$(foreach t,$(FTQ_UNIT_TESTS),$(FTQ_VL_DIR)/Vtb +test=$(t) +mode=$(FTQ_MODE_$(t)) \
	    +seed=$(FTQ_SEED_$(t)) +cycles=$(FTQ_CYCLES_$(t)) \
	    +verilator+coverage+file+$(FTQ_VL_DIR)/$(t).dat > $(FTQ_VL_DIR)/$(t).log 2>&1; \
	    grep -E "^(PASS|FAIL)" $(FTQ_VL_DIR)/$(t).log || echo "FAIL $(t): no verdict";)
