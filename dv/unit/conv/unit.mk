# =============================================================================
# unit.mk : convergence learner unit testbench runs
# =============================================================================

CONV_UNIT_DIR := $(ROOT)/dv/unit/conv
CONV_UNIT_SV  := $(CONV_UNIT_DIR)/tb_conv.sv
CONV_UNIT_RTL  = $(wildcard $(abspath $(RTL_ROOT))/conv/*.v)
CONV_TIMEOUT  ?= 300
CONV_PLUSARGS ?=

# Test              mode   seed  cycles
CONV_UNIT_CASES := unit_conv_mix     mix    1     40000 \
                   unit_conv_mix2    mix    2     40000 \
                   unit_conv_flush   flush  3     40000 \
                   unit_conv_win     win    4     40000 \
                   unit_conv_stale   stale  5     40000

conv_field = $(word $(2),$(wordlist $(1),$(words $(CONV_UNIT_CASES)),$(CONV_UNIT_CASES)))
CONV_ROWS ?= 1 5 9 13 17
CONV_UNIT_TESTS := $(foreach i,$(CONV_ROWS),$(word $(i),$(CONV_UNIT_CASES)))
$(foreach i,$(CONV_ROWS),$(eval CONV_MODE_$(word $(i),$(CONV_UNIT_CASES))   := $(call conv_field,$(i),2)) \
                        $(eval CONV_SEED_$(word $(i),$(CONV_UNIT_CASES))   := $(call conv_field,$(i),3)) \
                        $(eval CONV_CYCLES_$(word $(i),$(CONV_UNIT_CASES)) := $(call conv_field,$(i),4)))

UNIT_TESTS += $(CONV_UNIT_TESTS)

.PHONY: unit-conv

unit-conv: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(CONV_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(CONV_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(CONV_UNIT_SV) $(CONV_UNIT_RTL)
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(CONV_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(CONV_UNIT_RTL) $(CONV_UNIT_SV) $(SIM_TOP) tb $(SIM_SEED) $(CONV_SEED_$*) \
	    +test=$* +mode=$(CONV_MODE_$*) +seed=$(CONV_SEED_$*) +cycles=$(CONV_CYCLES_$*) $(CONV_PLUSARGS) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status
