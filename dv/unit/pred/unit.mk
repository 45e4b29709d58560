# =============================================================================
# unit.mk : predication unit testbench runs
# =============================================================================

PRED_UNIT_DIR := $(ROOT)/dv/unit/pred
PRED_UNIT_RTL  = $(wildcard $(abspath $(RTL_ROOT))/pred/*.v)
PRED_TIMEOUT  ?= 120

# Test                 bench           seed  cycles  learner writes in percent of cycles
PRED_UNIT_CASES := unit_pred_table    tb_pred_table   1     20000   8 \
                   unit_pred_table_2  tb_pred_table   2     20000   8 \
                   unit_pred_table_w  tb_pred_table   3     20000   60 \
                   unit_pred_rgn      tb_pred_rgn     1     0       0 \
                   unit_pred_match    tb_pred_match   1     20000   0

pred_field = $(word $(2),$(wordlist $(1),$(words $(PRED_UNIT_CASES)),$(PRED_UNIT_CASES)))
PRED_ROWS ?= 1 6 11 16 21
PRED_UNIT_TESTS := $(foreach i,$(PRED_ROWS),$(word $(i),$(PRED_UNIT_CASES)))
$(foreach i,$(PRED_ROWS),$(eval PRED_BENCH_$(word $(i),$(PRED_UNIT_CASES))  := $(call pred_field,$(i),2)) \
                         $(eval PRED_SEED_$(word $(i),$(PRED_UNIT_CASES))   := $(call pred_field,$(i),3)) \
                         $(eval PRED_CYCLES_$(word $(i),$(PRED_UNIT_CASES)) := $(call pred_field,$(i),4)) \
                         $(eval PRED_WR_$(word $(i),$(PRED_UNIT_CASES))     := $(call pred_field,$(i),5)))

UNIT_TESTS += $(PRED_UNIT_TESTS)

.PHONY: unit-pred

unit-pred: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(PRED_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(PRED_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(PRED_UNIT_DIR)/tb_pred_table.sv $(PRED_UNIT_DIR)/tb_pred_rgn.sv $(PRED_UNIT_DIR)/tb_pred_match.sv \
        $(PRED_UNIT_RTL)
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(PRED_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(PRED_UNIT_RTL) $(PRED_UNIT_DIR)/$(PRED_BENCH_$*).sv $(SIM_TOP) tb $(SIM_SEED) $(PRED_SEED_$*) \
	    +test=$* +seed=$(PRED_SEED_$*) +cycles=$(PRED_CYCLES_$*) +wr_rate=$(PRED_WR_$*) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status
