# =============================================================================
# unit.mk : lv_bpd unit testbench runs
# =============================================================================

BPD_UNIT_DIR := $(ROOT)/dv/unit/bpd
BPD_UNIT_SV  := $(BPD_UNIT_DIR)/tb_bpd.sv
BPD_UNIT_RTL  = $(wildcard $(abspath $(RTL_ROOT))/common/*.v) \
                $(wildcard $(abspath $(RTL_ROOT))/bpd/*.v) \
                $(wildcard $(ROOT)/dv/models/asap7/*.v)
BPD_UNIT_LIB := $(BUILD)/unit/bpd/libbpdunit
BPD_TIMEOUT  ?= 300

# Test             mode    seed  cycles  components
BPD_UNIT_CASES := unit_bpd_rand1   rand    1     30000   8 \
                  unit_bpd_repair  repair  2     30000   8 \
                  unit_bpd_tage2   rand    3     30000   2

bpd_field = $(word $(2),$(wordlist $(1),$(words $(BPD_UNIT_CASES)),$(BPD_UNIT_CASES)))
BPD_ROWS ?= 1 6 11
BPD_UNIT_TESTS := $(foreach i,$(BPD_ROWS),$(word $(i),$(BPD_UNIT_CASES)))
$(foreach i,$(BPD_ROWS),$(eval BPD_MODE_$(word $(i),$(BPD_UNIT_CASES))   := $(call bpd_field,$(i),2)) \
                       $(eval BPD_SEED_$(word $(i),$(BPD_UNIT_CASES))   := $(call bpd_field,$(i),3)) \
                       $(eval BPD_CYCLES_$(word $(i),$(BPD_UNIT_CASES)) := $(call bpd_field,$(i),4)) \
                       $(eval BPD_TAGE_$(word $(i),$(BPD_UNIT_CASES))   := $(call bpd_field,$(i),5)))

UNIT_TESTS += $(BPD_UNIT_TESTS)

.PHONY: unit-bpd

unit-bpd: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(BPD_UNIT_TESTS)))

# The predictor model and its DPI entry points
$(BPD_UNIT_LIB).so: $(call cxx_objects,$(TLM_DIR)/tlm_bpd.cpp $(TLM_DIR)/tlm_core.cpp $(BPD_UNIT_DIR)/bpd_unit.cpp)
	@mkdir -p $(@D)
	$(CXX) $(HARNESS_CXXFLAGS) -shared -o $@ $^

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(BPD_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(BPD_UNIT_SV) $(BPD_UNIT_RTL) $(BPD_UNIT_LIB).so
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(BPD_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(BPD_UNIT_RTL) $(BPD_UNIT_SV) $(SIM_DPI_LIB) $(BPD_UNIT_LIB) \
	    $(SIM_PARAM) TAGE_NUM=$(BPD_TAGE_$*) $(SIM_TOP) tb $(SIM_SEED) $(BPD_SEED_$*) \
	    +test=$* +mode=$(BPD_MODE_$*) +seed=$(BPD_SEED_$*) +cycles=$(BPD_CYCLES_$*) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status
