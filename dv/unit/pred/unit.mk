# =============================================================================
# unit.mk : predication table testbench runs
# =============================================================================

PRED_UNIT_DIR := $(ROOT)/dv/unit/pred
PRED_UNIT_SV  := $(PRED_UNIT_DIR)/tb_pred_table.sv
PRED_UNIT_RTL  = $(abspath $(RTL_ROOT))/pred/lv_pred_table.v
PRED_TIMEOUT  ?= 120

# Test                 seed  cycles
PRED_UNIT_CASES := unit_pred_table    1     20000 \
                   unit_pred_table_2  2     20000

pred_field = $(word $(2),$(wordlist $(1),$(words $(PRED_UNIT_CASES)),$(PRED_UNIT_CASES)))
PRED_ROWS ?= 1 4
PRED_UNIT_TESTS := $(foreach i,$(PRED_ROWS),$(word $(i),$(PRED_UNIT_CASES)))
$(foreach i,$(PRED_ROWS),$(eval PRED_SEED_$(word $(i),$(PRED_UNIT_CASES))   := $(call pred_field,$(i),2)) \
                         $(eval PRED_CYCLES_$(word $(i),$(PRED_UNIT_CASES)) := $(call pred_field,$(i),3)))

UNIT_TESTS += $(PRED_UNIT_TESTS)

.PHONY: unit-pred

unit-pred: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(PRED_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(PRED_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(PRED_UNIT_SV) $(PRED_UNIT_RTL)
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(PRED_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(PRED_UNIT_RTL) $(PRED_UNIT_SV) $(SIM_TOP) tb $(SIM_SEED) $(PRED_SEED_$*) \
	    +test=$* +seed=$(PRED_SEED_$*) +cycles=$(PRED_CYCLES_$*) > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status
