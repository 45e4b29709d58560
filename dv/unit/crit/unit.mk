# =============================================================================
# unit.mk : critical-branch table testbench runs
# =============================================================================

CRIT_UNIT_DIR := $(ROOT)/dv/unit/crit
CRIT_UNIT_SV  := $(ROOT)/dv/checkers/lv_crit_chk.sv $(CRIT_UNIT_DIR)/tb_crit.sv
CRIT_UNIT_RTL  = $(abspath $(RTL_ROOT))/crit/lv_crit.v
CRIT_TIMEOUT  ?= 300

# Test               mode  seed  cycles
CRIT_UNIT_CASES := unit_crit_rand1  rand  1     200000 \
                   unit_crit_rand2  rand  2     200000 \
                   unit_crit_hot    hot   3     200000 \
                   unit_crit_foreign foreign 4  100

crit_field = $(word $(2),$(wordlist $(1),$(words $(CRIT_UNIT_CASES)),$(CRIT_UNIT_CASES)))
CRIT_ROWS ?= 1 5 9 13
CRIT_UNIT_TESTS := $(foreach i,$(CRIT_ROWS),$(word $(i),$(CRIT_UNIT_CASES)))
$(foreach i,$(CRIT_ROWS),$(eval CRIT_MODE_$(word $(i),$(CRIT_UNIT_CASES))   := $(call crit_field,$(i),2)) \
                        $(eval CRIT_SEED_$(word $(i),$(CRIT_UNIT_CASES))   := $(call crit_field,$(i),3)) \
                        $(eval CRIT_CYCLES_$(word $(i),$(CRIT_UNIT_CASES)) := $(call crit_field,$(i),4)))

UNIT_TESTS += $(CRIT_UNIT_TESTS)

.PHONY: unit-crit

unit-crit: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(CRIT_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(CRIT_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(CRIT_UNIT_SV) $(CRIT_UNIT_RTL)
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(CRIT_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(CRIT_UNIT_RTL) $(CRIT_UNIT_SV) $(SIM_TOP) tb $(SIM_SEED) $(CRIT_SEED_$*) \
	    +test=$* +mode=$(CRIT_MODE_$*) +seed=$(CRIT_SEED_$*) +cycles=$(CRIT_CYCLES_$*) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status
