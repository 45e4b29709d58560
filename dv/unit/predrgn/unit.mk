# =============================================================================
# unit.mk : independent predication table and region marking runs
# =============================================================================

PREDRGN_UNIT_DIR := $(ROOT)/dv/unit/predrgn
PREDRGN_TIMEOUT  ?= 120
PREDRGN_PLUSARGS ?=

PREDRGN_RTL_tab = $(wildcard $(abspath $(RTL_ROOT))/pred/*.v)
PREDRGN_RTL_de  = $(wildcard $(abspath $(RTL_ROOT))/dec/*.v)

# Test                   bench  mode   seed  cycles
PREDRGN_UNIT_CASES := unit_predrgn_tab       tab    tab    1     20000 \
                      unit_predrgn_dir       tab    dir    1     600 \
                      unit_predrgn_mix       tab    mix    1     20000 \
                      unit_predrgn_mix2      tab    mix    2     20000 \
                      unit_predrgn_wr        tab    wr     3     20000 \
                      unit_predrgn_redir     tab    redir  4     20000 \
                      unit_predrgn_rst       tab    rst    5     40000 \
                      unit_predrgn_dead      tab    dead   6     20000 \
                      unit_predrgn_de_mix    de     mix    1     20000 \
                      unit_predrgn_de_mix2   de     mix    2     20000 \
                      unit_predrgn_de_err    de     err    3     20000 \
                      unit_predrgn_de_flush  de     flush  4     40000 \
                      unit_predrgn_de_bp     de     bp     5     20000 \
                      unit_predrgn_de_rst    de     rst    6     20000 \
                      unit_predrgn_de_bmax   de     bmax   7     20000 \
                      unit_predrgn_de_dir    de     dir    8     8000

predrgn_field = $(word $(2),$(wordlist $(1),$(words $(PREDRGN_UNIT_CASES)),$(PREDRGN_UNIT_CASES)))
PREDRGN_ROWS ?= 1 6 11 16 21 26 31 36 41 46 51 56 61 66 71 76
PREDRGN_UNIT_TESTS := $(foreach i,$(PREDRGN_ROWS),$(word $(i),$(PREDRGN_UNIT_CASES)))
$(foreach i,$(PREDRGN_ROWS),$(eval PREDRGN_BENCH_$(word $(i),$(PREDRGN_UNIT_CASES))  := $(call predrgn_field,$(i),2)) \
                            $(eval PREDRGN_MODE_$(word $(i),$(PREDRGN_UNIT_CASES))   := $(call predrgn_field,$(i),3)) \
                            $(eval PREDRGN_SEED_$(word $(i),$(PREDRGN_UNIT_CASES))   := $(call predrgn_field,$(i),4)) \
                            $(eval PREDRGN_CYCLES_$(word $(i),$(PREDRGN_UNIT_CASES)) := $(call predrgn_field,$(i),5)))

UNIT_TESTS += $(PREDRGN_UNIT_TESTS)

.PHONY: unit-predrgn

unit-predrgn: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(PREDRGN_UNIT_TESTS)))

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(PREDRGN_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(wildcard $(PREDRGN_UNIT_DIR)/*.sv) $(PREDRGN_RTL_tab) $(PREDRGN_RTL_de)
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(PREDRGN_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(PREDRGN_RTL_$(PREDRGN_BENCH_$*)) $(PREDRGN_UNIT_DIR)/tb_predrgn_$(PREDRGN_BENCH_$*).sv \
	    $(SIM_TOP) tb $(SIM_SEED) $(PREDRGN_SEED_$*) \
	    +test=$* +mode=$(PREDRGN_MODE_$*) +seed=$(PREDRGN_SEED_$*) +cycles=$(PREDRGN_CYCLES_$*) $(PREDRGN_PLUSARGS) \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh $* $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status
