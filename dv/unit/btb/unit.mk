# =============================================================================
# unit.mk : lv_btb unit testbench runs
# =============================================================================

BTB_UNIT_DIR := $(ROOT)/dv/unit/btb
BTB_UNIT_SV  := $(BTB_UNIT_DIR)/tb_btb.sv
BTB_UNIT_RTL  = $(wildcard $(abspath $(RTL_ROOT))/common/*.v) \
                $(wildcard $(abspath $(RTL_ROOT))/btb/*.v) \
                $(wildcard $(ROOT)/dv/models/asap7/*.v)
BTB_TIMEOUT  ?= 300

# Test             mode   seed  cycles
BTB_UNIT_CASES := unit_btb_dir     dir    1     2000  \
                  unit_btb_rand1   rand   2     20000 \
                  unit_btb_burst   burst  3     20000

btb_field = $(word $(2),$(wordlist $(1),$(words $(BTB_UNIT_CASES)),$(BTB_UNIT_CASES)))
BTB_ROWS ?= 1 5 9
BTB_UNIT_TESTS := $(foreach i,$(BTB_ROWS),$(word $(i),$(BTB_UNIT_CASES)))
$(foreach i,$(BTB_ROWS),$(eval BTB_MODE_$(word $(i),$(BTB_UNIT_CASES))   := $(call btb_field,$(i),2)) \
                       $(eval BTB_SEED_$(word $(i),$(BTB_UNIT_CASES))   := $(call btb_field,$(i),3)) \
                       $(eval BTB_CYCLES_$(word $(i),$(BTB_UNIT_CASES)) := $(call btb_field,$(i),4)))

UNIT_TESTS += $(BTB_UNIT_TESTS)

.PHONY: unit-btb

unit-btb: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(BTB_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(BTB_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(BTB_UNIT_SV) $(BTB_UNIT_RTL)
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(BTB_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(BTB_UNIT_RTL) $(BTB_UNIT_SV) $(SIM_TOP) tb $(SIM_SEED) $(BTB_SEED_$*) \
	    +test=$* +mode=$(BTB_MODE_$*) +seed=$(BTB_SEED_$*) +cycles=$(BTB_CYCLES_$*) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status
