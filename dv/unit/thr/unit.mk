# =============================================================================
# unit.mk : throttle unit testbench runs
# =============================================================================

THR_UNIT_DIR := $(ROOT)/dv/unit/thr
THR_UNIT_SV  := $(ROOT)/dv/checkers/lv_thr_chk.sv $(THR_UNIT_DIR)/tb_thr.sv
THR_UNIT_RTL  = $(abspath $(RTL_ROOT))/thr/lv_thr.v
THR_TIMEOUT  ?= 300

# Test              mode    seed  cycles
THR_UNIT_CASES := unit_thr_fsm     fsm     1     400000 \
                  unit_thr_lowipc  lowipc  2     8000000 \
                  unit_thr_reset   reset   3     400000 \
                  unit_thr_rand1   rand    4     3000000 \
                  unit_thr_rand2   rand    5     3000000

thr_field = $(word $(2),$(wordlist $(1),$(words $(THR_UNIT_CASES)),$(THR_UNIT_CASES)))
THR_ROWS ?= 1 5 9 13 17
THR_UNIT_TESTS := $(foreach i,$(THR_ROWS),$(word $(i),$(THR_UNIT_CASES)))
$(foreach i,$(THR_ROWS),$(eval THR_MODE_$(word $(i),$(THR_UNIT_CASES))   := $(call thr_field,$(i),2)) \
                        $(eval THR_SEED_$(word $(i),$(THR_UNIT_CASES))   := $(call thr_field,$(i),3)) \
                        $(eval THR_CYCLES_$(word $(i),$(THR_UNIT_CASES)) := $(call thr_field,$(i),4)))

UNIT_TESTS += $(THR_UNIT_TESTS)

.PHONY: unit-thr

unit-thr: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(THR_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(THR_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(THR_UNIT_SV) $(THR_UNIT_RTL)
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(THR_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(THR_UNIT_RTL) $(THR_UNIT_SV) $(SIM_TOP) tb $(SIM_SEED) $(THR_SEED_$*) \
	    +test=$* +mode=$(THR_MODE_$*) +seed=$(THR_SEED_$*) +cycles=$(THR_CYCLES_$*) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status
