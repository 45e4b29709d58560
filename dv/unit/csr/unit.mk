# =============================================================================
# unit.mk : register map, control-register and counter tests
# =============================================================================

CSR_CTL_ARGS := +ctl_pred_en=0 +ctl_body_max=40 +ctl_learn_win=3 +ctl_crit_win=12 \
                +ctl_epoch_len=7 +ctl_thr_shift=0 +ctl_thr_period=4

# Test         program    plusargs
CSR_TOP_TESTS := csr_map csr_map_stress csr_map_reset csr_counts csr_counts_bursty

TEST_PROG_csr_map        := isa_alu
TEST_ARGS_csr_map        := +csr_sweep=1 +csr_rate=20 +csr_ctl_writes=1 $(CSR_CTL_ARGS)
TEST_PROG_csr_map_stress := rand_1
TEST_ARGS_csr_map_stress := +csr_sweep=1 +csr_rate=50 $(CSR_CTL_ARGS) $(STRESS_ARGS)
TEST_PROG_csr_map_reset  := isa_ldst
TEST_ARGS_csr_map_reset  := +csr_sweep=1 +csr_rate=30 +csr_ctl_writes=1 +reset_at=400 $(CSR_CTL_ARGS)

# Frequent reads of every counter against the transfers and resolutions on
# the ports. Each run must meet groups and statuses offered in flush cycles
# with the back end ready, and mispredicted swaps, and read the counters of
# both after they happened. Statuses meet a flush only when they wait, so the
# region-status port stalls in bursts or holds.
CSR_COUNT_CASES := dropped_groups,dropped_statuses,swap_mispredicts,CNT_DISPATCHED,CNT_MIS_RET,CNT_RGN_CLOSE
CSR_COUNT_ARGS  := +csr_rate=40 +ctl_epoch_len=0
TEST_ARGS_csr_counts        := $(CSR_COUNT_ARGS) +be_rgn_mode=bursty +be_rgn_percent=50
TEST_PROG_csr_counts_bursty := csr_counts
TEST_ARGS_csr_counts_bursty := $(CSR_COUNT_ARGS) +be_stall_mode=bursty +be_rgn_mode=hold +be_rgn_hold=20
TEST_POST_csr_counts        := $(PYTHON) $(ROOT)/dv/scripts/require_csr.py $(CSR_COUNT_CASES)
TEST_POST_csr_counts_bursty := $(TEST_POST_csr_counts)

UNIT_TESTS += regs_check $(CSR_TOP_TESTS)

.PHONY: regs-check

regs-check:
	$(PYTHON) $(ROOT)/sw/gen_regs.py --check

$(TEST_OUT)/regs_check/result: $(ROOT)/sw/gen_regs.py $(ROOT)/sw/lv_fe_regs.h $(ROOT)/doc/interface.rst \
        $(ROOT)/rtl/include/lv_csr.vh $(ROOT)/rtl/include/lv_ctl.vh
	@mkdir -p $(@D)
	@if $(PYTHON) $(ROOT)/sw/gen_regs.py --check > $(@D)/check.log 2>&1; then \
	    echo "PASS regs_check" > $@; \
	else echo "FAIL regs_check: $$(head -n 1 $(@D)/check.log)" > $@; fi; \
	cat $@; grep -q '^PASS' $@

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(CSR_TOP_TESTS))): $(TEST_OUT)/%/result: \
    $(PROGS_DIR)/$$(call test_prog,$$*).elf $(PROGS_DIR)/$$(call test_prog,$$*).spike.log \
    $(HARNESS_LIB).so $(TB_SV) $(TB_SVH)
	$(call run_test,$*,$(call test_elf,$*),$(call test_log,$*),$(call test_seed,$*),$(TEST_ARGS_$*),$(TEST_SIM_$*))
	$(if $(TEST_POST_$*),@$(TEST_POST_$*) $* $(TEST_OUT)/$*)

# =============================================================================
# Event unit testbench
# =============================================================================

CSR_UNIT_DIR := $(ROOT)/dv/unit/csr
CSR_TIMEOUT  ?= 120

UNIT_TESTS += unit_csr_evt

$(TEST_OUT)/unit_csr_evt/result: $(CSR_UNIT_DIR)/tb_csr_evt.sv $(abspath $(RTL_ROOT))/csr/lv_csr_evt.v
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(CSR_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(abspath $(RTL_ROOT))/csr/lv_csr_evt.v $(CSR_UNIT_DIR)/tb_csr_evt.sv \
	    $(SIM_TOP) tb $(SIM_SEED) 1 +test=unit_csr_evt +seed=1 +cycles=20000 \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh unit_csr_evt $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status

# =============================================================================
# Counter unit testbench
# =============================================================================

CSR_CNT_RTL := $(addprefix $(abspath $(RTL_ROOT))/csr/,lv_csr.v lv_csr_cnt.v)

UNIT_TESTS += unit_csr_cnt

$(TEST_OUT)/unit_csr_cnt/result: $(CSR_UNIT_DIR)/tb_csr_cnt.sv $(CSR_CNT_RTL)
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(CSR_TIMEOUT) $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	    -I$(abspath $(INC)) $(CSR_CNT_RTL) $(CSR_UNIT_DIR)/tb_csr_cnt.sv \
	    $(SIM_TOP) tb $(SIM_SEED) 1 +test=unit_csr_cnt +seed=1 +cycles=20000 \
	    > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh unit_csr_cnt $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status
