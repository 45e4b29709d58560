# =============================================================================
# unit.mk : region marking unit testbench runs
# =============================================================================

RGN_UNIT_DIR := $(ROOT)/dv/unit/rgn
RGN_UNIT_SV  := $(ROOT)/dv/checkers/lv_rgn_chk.sv $(ROOT)/dv/checkers/lv_tag_chk.sv \
                $(RGN_UNIT_DIR)/tb_rgn.sv
RGN_UNIT_RTL  = $(wildcard $(abspath $(RTL_ROOT))/dec/*.v)
RGN_TIMEOUT  ?= 300
RGN_PLUSARGS ?=

# Test             mode   seed  cycles
RGN_UNIT_CASES := unit_rgn_mix     mix    1     30000 \
                  unit_rgn_mix2    mix    2     30000 \
                  unit_rgn_err     err    3     30000 \
                  unit_rgn_flush   flush  4     30000 \
                  unit_rgn_bp      bp     5     30000 \
                  unit_rgn_rst     rst    6     30000

rgn_field = $(word $(2),$(wordlist $(1),$(words $(RGN_UNIT_CASES)),$(RGN_UNIT_CASES)))
RGN_ROWS ?= 1 5 9 13 17 21
RGN_UNIT_TESTS := $(foreach i,$(RGN_ROWS),$(word $(i),$(RGN_UNIT_CASES)))
$(foreach i,$(RGN_ROWS),$(eval RGN_MODE_$(word $(i),$(RGN_UNIT_CASES))   := $(call rgn_field,$(i),2)) \
                        $(eval RGN_SEED_$(word $(i),$(RGN_UNIT_CASES))   := $(call rgn_field,$(i),3)) \
                        $(eval RGN_CYCLES_$(word $(i),$(RGN_UNIT_CASES)) := $(call rgn_field,$(i),4)))

UNIT_TESTS += $(RGN_UNIT_TESTS)

.PHONY: unit-rgn

unit-rgn: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(RGN_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(RGN_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(RGN_UNIT_SV) $(RGN_UNIT_RTL)
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(RGN_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(RGN_UNIT_RTL) $(RGN_UNIT_SV) $(SIM_TOP) tb $(SIM_SEED) $(RGN_SEED_$*) \
	    +test=$* +mode=$(RGN_MODE_$*) +seed=$(RGN_SEED_$*) +cycles=$(RGN_CYCLES_$*) $(RGN_PLUSARGS) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status
