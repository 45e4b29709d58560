# =============================================================================
# unit.mk : lv_icache unit testbench runs
# =============================================================================

IC_UNIT_DIR := $(ROOT)/dv/unit/icache
IC_UNIT_SV  := $(IC_UNIT_DIR)/lv_icache_chk.sv $(ROOT)/dv/checkers/lv_fb_chk.sv \
               $(IC_UNIT_DIR)/tb_icache.sv
IC_UNIT_RTL  = $(wildcard $(abspath $(RTL_ROOT))/common/*.v) \
               $(wildcard $(abspath $(RTL_ROOT))/icache/*.v) \
               $(wildcard $(ROOT)/dv/models/asap7/*.v)
UNIT_TIMEOUT ?= 300

# Test            mode   seed  cycles
IC_UNIT_CASES := unit_icache_s1    s1     1     100000 \
                 unit_icache_s2    s2     2     100000 \
                 unit_icache_dir   dir    3     0      \
                 unit_icache_rst   rst    4     60000  \
                 unit_icache_rinit rinit  5     30000  \
                 unit_icache_err   err    6     0

ic_field = $(word $(2),$(wordlist $(1),$(words $(IC_UNIT_CASES)),$(IC_UNIT_CASES)))
IC_UNIT_TESTS := $(foreach i,1 5 9 13 17 21,$(word $(i),$(IC_UNIT_CASES)))
$(foreach i,1 5 9 13 17 21,$(eval IC_MODE_$(word $(i),$(IC_UNIT_CASES))   := $(call ic_field,$(i),2)) \
                           $(eval IC_SEED_$(word $(i),$(IC_UNIT_CASES))   := $(call ic_field,$(i),3)) \
                           $(eval IC_CYCLES_$(word $(i),$(IC_UNIT_CASES)) := $(call ic_field,$(i),4)))

# Random start state of the cache's own flops and RAM models
IC_INIT_unit_icache_rinit = $(subst lv_fe_top,lv_icache,$(SIM_RANDOM_INIT))

UNIT_TESTS += $(IC_UNIT_TESTS)

.PHONY: unit-icache

unit-icache: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(IC_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(IC_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(IC_UNIT_SV) $(IC_UNIT_RTL)
	@mkdir -p $(@D)
	@if [ "$*" = unit_icache_rinit ] && [ -z "$(IC_INIT_$*)" ]; then \
	    echo "FAIL $*: no random-start option for the simulator" > $@; cat $@; exit 1; fi
	@cd $(@D) && timeout $(UNIT_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) $(IC_INIT_$*) \
	    -I$(abspath $(INC)) $(IC_UNIT_RTL) $(IC_UNIT_SV) $(SIM_TOP) tb $(SIM_SEED) $(IC_SEED_$*) \
	    +test=$* +mode=$(IC_MODE_$*) +seed=$(IC_SEED_$*) +cycles=$(IC_CYCLES_$*) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status

# =============================================================================
# Verilator build of the same testbench, for line and branch coverage
# =============================================================================

IC_VL_DIR := $(BUILD)/unit/vl_icache

.PHONY: unit-icache-cov

$(IC_VL_DIR)/Vtb: $(IC_UNIT_SV) $(IC_UNIT_RTL)
	@mkdir -p $(IC_VL_DIR)
	verilator --binary --timing --assert --coverage-line --timescale 1ns/1ps \
	    -Wno-fatal -Wno-lint -Wno-style --top-module tb -j 0 -I$(abspath $(INC)) \
	    $(IC_UNIT_RTL) $(IC_UNIT_SV) -Mdir $(IC_VL_DIR) -o Vtb > $(IC_VL_DIR)/build.log 2>&1 \
	    || { tail -20 $(IC_VL_DIR)/build.log; exit 1; }

unit-icache-cov: $(IC_VL_DIR)/Vtb
	@$(foreach t,$(IC_UNIT_TESTS),$(IC_VL_DIR)/Vtb +test=$(t) +mode=$(IC_MODE_$(t)) \
	    +seed=$(IC_SEED_$(t)) +cycles=$(IC_CYCLES_$(t)) \
	    +verilator+coverage+file+$(IC_VL_DIR)/$(t).dat > $(IC_VL_DIR)/$(t).log 2>&1; \
	    grep -E "^(PASS|FAIL)" $(IC_VL_DIR)/$(t).log || echo "FAIL $(t): no verdict";)
