# =============================================================================
# unit.mk : loop predictor testbench runs
# =============================================================================

LOOP_UNIT_DIR := $(ROOT)/dv/unit/loop

LOOP_UNIT_SV  := $(ROOT)/dv/checkers/lv_loop_chk.sv $(LOOP_UNIT_DIR)/tb_loop.sv
LOOP_UNIT_RTL  = $(abspath $(RTL_ROOT))/bpd/lv_bpd_loop.v
LOOP_TIMEOUT  ?= 300

# Test              mode    seed  cycles
LOOP_UNIT_CASES := unit_loop_rand1  rand    1     1000000 \
                   unit_loop_rand2  repair  2     1000000 \
                   unit_loop_loops  loops   3     1000000 \
                   unit_loop_lost   lost    4     1000000 \
                   unit_loop_follow follow  5     1000000

loop_field = $(word $(2),$(wordlist $(1),$(words $(LOOP_UNIT_CASES)),$(LOOP_UNIT_CASES)))
LOOP_ROWS ?= 1 5 9 13 17
LOOP_UNIT_TESTS := $(foreach i,$(LOOP_ROWS),$(word $(i),$(LOOP_UNIT_CASES)))
$(foreach i,$(LOOP_ROWS),$(eval LOOP_MODE_$(word $(i),$(LOOP_UNIT_CASES))   := $(call loop_field,$(i),2)) \
                        $(eval LOOP_SEED_$(word $(i),$(LOOP_UNIT_CASES))   := $(call loop_field,$(i),3)) \
                        $(eval LOOP_CYCLES_$(word $(i),$(LOOP_UNIT_CASES)) := $(call loop_field,$(i),4)))

UNIT_TESTS += $(LOOP_UNIT_TESTS)

.PHONY: unit-loop

unit-loop: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(LOOP_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(LOOP_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(LOOP_UNIT_SV) $(LOOP_UNIT_RTL)
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(LOOP_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(LOOP_UNIT_RTL) $(LOOP_UNIT_SV) $(SIM_TOP) tb $(SIM_SEED) $(LOOP_SEED_$*) \
	    +test=$* +mode=$(LOOP_MODE_$*) +seed=$(LOOP_SEED_$*) +cycles=$(LOOP_CYCLES_$*) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status
