# =============================================================================
# unit.mk : decode and rename unit testbench runs
# =============================================================================

REN_UNIT_DIR := $(ROOT)/dv/unit/ren
REN_UNIT_SV  := $(ROOT)/dv/checkers/lv_ren_chk.sv $(REN_UNIT_DIR)/tb_ren.sv
REN_UNIT_RTL  = $(wildcard $(abspath $(RTL_ROOT))/common/*.v) \
                $(wildcard $(abspath $(RTL_ROOT))/dec/*.v) \
                $(wildcard $(abspath $(RTL_ROOT))/ren/*.v) \
                $(wildcard $(ROOT)/dv/models/asap7/*.v)
REN_TIMEOUT  ?= 120
REN_PLUSARGS ?=

# Test             mode  seed  cycles
REN_UNIT_CASES := unit_ren_s1     s1    1     40000 \
                  unit_ren_s2     s2    2     40000 \
                  unit_ren_bp     bp    3     30000 \
                  unit_ren_rst    rst   4     30000 \
                  unit_ren_rinit  s1    5     20000 \
                  unit_ren_tq     tq    6     30000

ren_field = $(word $(2),$(wordlist $(1),$(words $(REN_UNIT_CASES)),$(REN_UNIT_CASES)))
REN_ROWS ?= 1 5 9 13 17 21
REN_UNIT_TESTS := $(foreach i,$(REN_ROWS),$(word $(i),$(REN_UNIT_CASES)))
$(foreach i,$(REN_ROWS),$(eval REN_MODE_$(word $(i),$(REN_UNIT_CASES))   := $(call ren_field,$(i),2)) \
                        $(eval REN_SEED_$(word $(i),$(REN_UNIT_CASES))   := $(call ren_field,$(i),3)) \
                        $(eval REN_CYCLES_$(word $(i),$(REN_UNIT_CASES)) := $(call ren_field,$(i),4)))

# Random start state of every flop in decode and rename
REN_INIT_unit_ren_rinit = $(subst --two-state-module lv_fe_top,--two-state-module lv_dec \
                          --two-state-module lv_ren,$(SIM_RANDOM_INIT))

UNIT_TESTS += $(REN_UNIT_TESTS)

.PHONY: unit-ren

unit-ren: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(REN_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(REN_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(REN_UNIT_SV) $(REN_UNIT_RTL)
	@mkdir -p $(@D)
	@if [ "$*" = unit_ren_rinit ] && [ -z "$(REN_INIT_$*)" ]; then \
	    echo "FAIL $*: no random-start option for the simulator" > $@; cat $@; exit 1; fi
	@cd $(@D) && timeout $(REN_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) $(REN_INIT_$*) \
	    -I$(abspath $(INC)) $(REN_UNIT_RTL) $(REN_UNIT_SV) $(SIM_TOP) tb $(SIM_SEED) $(REN_SEED_$*) \
	    +test=$* +mode=$(REN_MODE_$*) +seed=$(REN_SEED_$*) +cycles=$(REN_CYCLES_$*) $(REN_PLUSARGS) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status

# =============================================================================
# Line and branch coverage of the same testbench in Verilator
# =============================================================================

REN_VL_DIR   ?= $(BUILD)/unit_ren/verilator
REN_VL_FLAGS ?= --binary --timing --assert --coverage-line --timescale 1ns/1ps -Wno-fatal \
                -Wno-lint -Wno-style --top-module tb -j 0

.PHONY: unit-ren-cov

$(REN_VL_DIR)/Vtb: $(REN_UNIT_SV) $(REN_UNIT_RTL)
	@mkdir -p $(REN_VL_DIR)
	verilator $(REN_VL_FLAGS) -I$(abspath $(INC)) $(REN_UNIT_RTL) $(REN_UNIT_SV) -Mdir $(REN_VL_DIR) \
	    > $(REN_VL_DIR)/build.log 2>&1 || { tail -40 $(REN_VL_DIR)/build.log; exit 1; }

REN_COV_TESTS = $(filter-out unit_ren_rinit,$(REN_UNIT_TESTS))

unit-ren-cov: $(REN_VL_DIR)/Vtb
	@status=0; \
	$(foreach t,$(REN_COV_TESTS),mkdir -p $(REN_VL_DIR)/$(t); \
	$(REN_VL_DIR)/Vtb +test=$(t) +mode=$(REN_MODE_$(t)) +seed=$(REN_SEED_$(t)) \
	    +cycles=$(REN_CYCLES_$(t)) +verilator+coverage+file+$(REN_VL_DIR)/$(t)/coverage.dat \
	    > $(REN_VL_DIR)/$(t)/vl.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $(t) $(REN_VL_DIR)/$(t)/vl.log $$? || status=1;) \
	verilator_coverage --write-info $(REN_VL_DIR)/coverage.info $(REN_VL_DIR)/*/coverage.dat; \
	exit $$status
