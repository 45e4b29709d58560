# =============================================================================
# coverage.mk : line, branch and cover-point coverage in Verilator
# =============================================================================

COV_DIR        ?= $(BUILD)/coverage
COV_RUNS       ?= $(COV_DIR)/runs
COV_SCRIPTS    := $(ROOT)/dv/coverage
COV_MIN_LINE   ?= 90
COV_MIN_BRANCH ?= 90
COV_VL_JOBS    ?= 2

# Start-up code is compiled without optimization, because the coverage
# declarations make it too large to optimise in reasonable time. -O1 halves
# the build against -O2 and runs about 10% slower.
COV_VL_FLAGS   ?= --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                  --coverage-line --top-module tb -j $(COV_VL_JOBS) \
                  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COV_VL_CXXFLAGS ?= -std=c++17 -frounding-math -I$(ROOT)/dv/harness -I$(ROOT)/dv/tlm

# =============================================================================
# Test set
# =============================================================================

# The CI set reaches every line, branch and cover-point value that the whole
# set reached on the current RTL, at the least CPU time. It was picked by
# select_tests.py from a run of COV_SET=all and must be picked again when a
# test or the RTL changes much. The divergence programs, the straddle programs
# and pred_vm_reset were added to it afterwards, for the end rules of CP29,
# the rest fetch of lv_ftq_tail and the training queue after a reset.
COV_SET        ?= ci
COV_CI_TOP     := ras_hints pred_intr pred_btb pred_vm pred_edges sweep_body8_kern_hammock \
                  sweep_epoch4k_kern_hammock rand_15 pred_fencei call_deep rand_4_bursty kern_bw17 \
                  kern_bw16 vm_fetch_fault isa_fp_s vm_asid intr_soft vm_sv48 vm_data_fault rand_12 \
                  trap_basic rvc_mix_stress fetch_fault intr_timer fence_i isa_ldst isa_amo \
                  pred_diverge pred_diverge_vm straddle_br pred_straddle pred_straddle_stress \
                  pred_straddle_reset pred_vm_reset

# Runs written for one cover value, added after the pick
COV_CI_TOP     += pred_intr_t3_stepped kern_throttle_flip flush_walk flush_pair pred_race
COV_CI_UNIT    := unit_thr_lowipc unit_thr_rand1

# The whole set is every top-level test except those listed as failing, which
# leave no coverage file, and those that need an option of the simulator (a
# parameter, a random start state or a probe)
COV_KNOWN      := $(shell awk '!/^\#/ && NF { print $$1 }' $(ROOT)/dv/known_issues.txt)
COV_ALL_TOP    := $(filter-out $(COV_KNOWN),$(foreach t,$(TOP_TESTS),$(if $(TEST_SIM_$(t)),,$(t))) \
                  $(STEP_TESTS))
COV_ALL_UNIT   := $(THR_UNIT_TESTS) $(CRIT_UNIT_TESTS)

COV_TOP_TESTS  ?= $(if $(filter all,$(COV_SET)),$(COV_ALL_TOP),$(COV_CI_TOP))
COV_UNIT_TESTS ?= $(if $(filter all,$(COV_SET)),$(COV_ALL_UNIT),$(COV_CI_UNIT))

cov_result = $(addprefix $(COV_RUNS)/,$(addsuffix /result,$(1)))

# =============================================================================
# Builds
# =============================================================================

COV_TOP_VL  := $(COV_DIR)/vl_top
COV_RTL_SRC := $(wildcard $(RTL_ROOT)/*.v $(RTL_ROOT)/*/*.v $(INC)/*.vh) $(MODELS)
COV_THR_VL  := $(COV_DIR)/vl_thr
COV_CRIT_VL := $(COV_DIR)/vl_crit

$(COV_TOP_VL)/Vtb: $(HARNESS_CPP) $(HARNESS_H) $(TB_SV) $(TB_SVH) $(RTL_F) $(COV_RTL_SRC)
	@mkdir -p $(@D)
	cd $(ROOT) && $(VERILATOR) $(COV_VL_FLAGS) -I$(INC) -I$(TB_INC) $(TB_RTL) $(TB_SV) $(HARNESS_CPP) \
	    -CFLAGS "$(COV_VL_CXXFLAGS)" -Mdir $(@D) > $(@D)/build.log 2>&1 \
	    || { tail -40 $(@D)/build.log; exit 1; }

$(COV_THR_VL)/Vtb: $(THR_UNIT_SV) $(THR_UNIT_RTL)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VL_FLAGS) -I$(abspath $(INC)) $(THR_UNIT_RTL) $(THR_UNIT_SV) -Mdir $(@D) \
	    > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(COV_CRIT_VL)/Vtb: $(CRIT_UNIT_SV) $(CRIT_UNIT_RTL)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VL_FLAGS) -I$(abspath $(INC)) $(CRIT_UNIT_RTL) $(CRIT_UNIT_SV) -Mdir $(@D) \
	    > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# =============================================================================
# Runs
# =============================================================================

# One top-level run: name, ELF file, Spike log, seed, plusargs. A run always
# leaves its result, and the verdict is taken when every run is done.
define cov_top_run
	@mkdir -p $(@D)
	@rm -f $(@D)/coverage.dat
	@cd $(ROOT) && start=$$(date +%s) && $(COV_TOP_VL)/Vtb +test=$(1) +elf=$(2) \
	    +spike_log=$(3) +seed=$(4) $(5) \
	    +verilator+seed+$(4) +verilator+coverage+file+$(@D)/coverage.dat \
	    > $(@D)/vl.log 2>&1; \
	status=$$?; { echo "$$start $$(date +%s)"; times; } > $(@D)/time; \
	$(RESULT) $(1) $(@D)/vl.log $$status > $@; cat $@
endef

COV_STEP_RUNS := $(filter $(STEP_TESTS),$(sort $(COV_ALL_TOP) $(COV_CI_TOP)))

$(call cov_result,$(filter-out $(COV_STEP_RUNS),$(sort $(COV_ALL_TOP) $(COV_CI_TOP)))): \
    $(COV_RUNS)/%/result: $(COV_TOP_VL)/Vtb \
    $(PROGS_DIR)/$$(call test_prog,$$*).elf $(PROGS_DIR)/$$(call test_prog,$$*).spike.log
	$(call cov_top_run,$*,$(call test_elf,$*),$(call test_log,$*),$(call test_seed,$*),$(TEST_ARGS_$*))

# Stepped runs take their program, log and plusargs from the stepped-run table
$(call cov_result,$(COV_STEP_RUNS)): $(COV_RUNS)/%/result: $(COV_TOP_VL)/Vtb \
    $(PROGS_DIR)/$$(call step_prog,$$*).elf $(PROGS_DIR)/$$(call step_prog,$$*).step.spike.log
	$(call cov_top_run,$*,$(call step_file,$*).elf,$(call step_file,$*).step.spike.log,$(call step_seed,$*),$(call step_args,$*))

$(call cov_result,$(THR_UNIT_TESTS)): $(COV_RUNS)/%/result: $(COV_THR_VL)/Vtb
	@mkdir -p $(@D)
	@rm -f $(@D)/coverage.dat
	@start=$$(date +%s) && $(COV_THR_VL)/Vtb +test=$* +mode=$(THR_MODE_$*) +seed=$(THR_SEED_$*) \
	    +cycles=$(THR_CYCLES_$*) +verilator+coverage+file+$(@D)/coverage.dat > $(@D)/vl.log 2>&1; \
	status=$$?; { echo "$$start $$(date +%s)"; times; } > $(@D)/time; \
	$(RESULT) $* $(@D)/vl.log $$status > $@; cat $@

$(call cov_result,$(CRIT_UNIT_TESTS)): $(COV_RUNS)/%/result: $(COV_CRIT_VL)/Vtb
	@mkdir -p $(@D)
	@rm -f $(@D)/coverage.dat
	@start=$$(date +%s) && $(COV_CRIT_VL)/Vtb +test=$* +mode=$(CRIT_MODE_$*) +seed=$(CRIT_SEED_$*) \
	    +cycles=$(CRIT_CYCLES_$*) +verilator+coverage+file+$(@D)/coverage.dat > $(@D)/vl.log 2>&1; \
	status=$$?; { echo "$$start $$(date +%s)"; times; } > $(@D)/time; \
	$(RESULT) $* $(@D)/vl.log $$status > $@; cat $@

# =============================================================================
# Verdict
# =============================================================================

.PHONY: coverage coverage-build

coverage-build: $(COV_TOP_VL)/Vtb $(if $(filter $(THR_UNIT_TESTS),$(COV_UNIT_TESTS)),$(COV_THR_VL)/Vtb) \
    $(if $(filter $(CRIT_UNIT_TESTS),$(COV_UNIT_TESTS)),$(COV_CRIT_VL)/Vtb)

coverage:
	rm -rf $(COV_RUNS)
	-$(MAKE) --no-print-directory -k coverage-build $(PROG_ELFS) $(PROG_LOGS)
	-$(MAKE) --no-print-directory -k $(call cov_result,$(COV_TOP_TESTS) $(COV_UNIT_TESTS))
	$(PYTHON) $(COV_SCRIPTS)/coverage.py --root $(ROOT) --runs $(COV_RUNS) --out $(COV_DIR) \
	    --known $(ROOT)/dv/known_issues.txt --min-line $(COV_MIN_LINE) --min-branch $(COV_MIN_BRANCH) \
	    --top $(COV_TOP_TESTS) --unit $(COV_UNIT_TESTS)
