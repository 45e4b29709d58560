# =============================================================================
# unit.mk : back-end self-test and stepped-interrupt runs
# =============================================================================

UNIT_TIMEOUT    ?= 300
BE_SELFTEST     := $(BUILD)/unit/be/be_selftest
BE_SELFTEST_SRC := $(ROOT)/dv/harness/be_selftest.cpp $(ROOT)/dv/harness/be_model.cpp \
                   $(ROOT)/dv/harness/be_exec.cpp $(ROOT)/dv/harness/be_decode.cpp \
                   $(ROOT)/dv/harness/be_fp.cpp $(ROOT)/dv/harness/mem.cpp

# Test: program, log, then the self-test's arguments
BE_UNIT_ARGS_unit_be_base     := isa_ldst spike.log 3 random
BE_UNIT_ARGS_unit_be_hammock  := kern_hammock spike.log 5 random rgn=100 div=20
BE_UNIT_ARGS_unit_be_hold     := kern_hammock spike.log 6 bursty rgn=60 div=10 lag=48 \
                                 rgnmode=hold
BE_UNIT_ARGS_unit_be_rgnrand  := intr_region spike.log 7 random rgn=100 div=20 rgnmode=random
BE_UNIT_ARGS_unit_be_step     := intr_step step.spike.log 8 random rgn=100 div=10 \
                                 rgnmode=bursty stepped
BE_UNIT_ARGS_unit_be_rand     := rand_7 spike.log 11 bursty rgn=100 div=15 lag=20 rgnmode=random
BE_UNIT_ARGS_unit_be_gtag     := kern_hammock spike.log 2 random gtag rgn=100 lag=48
BE_UNIT_ARGS_unit_be_status   := kern_hammock spike.log 2 random status rgn=50
BE_UNIT_ARGS_unit_be_src      := kern_hammock spike.log 2 random src rgn=50
BE_UNIT_ARGS_unit_be_old      := kern_hammock spike.log 2 random old rgn=50
BE_UNIT_ARGS_unit_be_ckpt     := kern_hammock spike.log 2 random ckpt rgn=50
BE_UNIT_ARGS_unit_be_lose     := kern_hammock spike.log 2 random lose rgn=50
BE_UNIT_ARGS_unit_be_mark     := kern_hammock spike.log 2 random mark rgn=100
BE_UNIT_ARGS_unit_be_early    := kern_hammock spike.log 2 random early rgn=100

BE_UNIT_TESTS := unit_be_base unit_be_hammock unit_be_hold unit_be_rgnrand unit_be_step \
                 unit_be_rand unit_be_gtag unit_be_status unit_be_src unit_be_old unit_be_ckpt \
                 unit_be_lose unit_be_mark unit_be_early

be_unit_prog = $(word 1,$(BE_UNIT_ARGS_$(1)))
be_unit_log  = $(word 2,$(BE_UNIT_ARGS_$(1)))
be_unit_args = $(wordlist 3,$(words $(BE_UNIT_ARGS_$(1))),$(BE_UNIT_ARGS_$(1)))

UNIT_TESTS += $(BE_UNIT_TESTS)

.PHONY: unit-be

unit-be: $(addprefix $(TEST_OUT)/,$(addsuffix /result,$(BE_UNIT_TESTS)))

$(BE_SELFTEST): $(call cxx_objects,$(BE_SELFTEST_SRC))
	@mkdir -p $(@D)
	$(CXX) -o $@ $^

# The verdict is the last line the self-test prints
$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(BE_UNIT_TESTS))): $(TEST_OUT)/%/result: \
        $(BE_SELFTEST) $(PROGS_DIR)/$$(call be_unit_prog,$$*).elf \
        $(PROGS_DIR)/$$(call be_unit_prog,$$*).$$(call be_unit_log,$$*)
	@mkdir -p $(@D)
	@timeout $(UNIT_TIMEOUT) $(BE_SELFTEST) $(PROGS_PATH)/$(call be_unit_prog,$*).elf \
	    $(PROGS_PATH)/$(call be_unit_prog,$*).$(call be_unit_log,$*) $(call be_unit_args,$*) \
	    > $(@D)/sim.log 2>&1; \
	status=$$?; verdict=$$(grep -E '^(PASS|FAIL): ' $(@D)/sim.log | tail -n 1); \
	case "$$status:$$verdict" in \
	    0:PASS*) echo "PASS $*" ;; \
	    *) echo "FAIL $*: exit status $$status, $$(echo "$$verdict" | cut -c 7-160)" ;; \
	esac > $@; cat $@; grep -q '^PASS' $@

# =============================================================================
# Interrupts at any instruction
# =============================================================================

# Spike stepped one instruction at a time in its interactive mode samples
# interrupts before every instruction
$(PROGS_DIR)/spike_step.cmd:
	@mkdir -p $(dir $@)
	@printf 'rs\n' > $@

$(PROGS_DIR)/%.step.spike.log: $(PROGS_DIR)/%.elf $(PROGS_DIR)/spike_step.cmd
	@test -x $(SPIKE) || { echo "spike not found at $(SPIKE)"; exit 1; }
	@LD_LIBRARY_PATH=$(SPIKE_DIR)/lib timeout $(SPIKE_LIMIT) \
	    $(SPIKE) -d --debug-cmd=$(PROGS_DIR)/spike_step.cmd $(SPIKE_ARGS) $< 2> $@.tmp > /dev/null; \
	status=$$?; \
	if [ $$status -ne 0 ]; then \
	    echo "FAIL $* under stepped spike, exit status $$status"; \
	    rm -f $@.tmp; exit 1; \
	fi
	@mv $@.tmp $@
	@echo "PASS $* under stepped spike"

# Test: program, seed, then plusargs
STEP_ARGS_intr_step_stepped    := intr_step 1 +be_rgn_mode=hold
STEP_ARGS_intr_region_stepped  := intr_region 1 +be_rgn_mode=bursty +be_stall_mode=random
STEP_ARGS_pred_intr_t3_stepped := pred_intr_t3 1 +ctl_epoch_len=0 +ctl_thr_shift=1

STEP_TESTS := intr_step_stepped intr_region_stepped pred_intr_t3_stepped

# With epochs of 4,096 instructions the type 3 entry predicates in every on
# epoch from the second epoch on, and a margin of half the off epoch keeps the
# throttle from moving it. The run must take interrupts next to type 3 body micro-ops under
# both guard directions.
TEST_POST_pred_intr_t3_stepped := $(PYTHON) $(ROOT)/dv/scripts/require_cover.py CP26 3T,3N

step_prog = $(word 1,$(STEP_ARGS_$(1)))
step_file = $(PROGS_PATH)/$(call step_prog,$(1))
step_seed = $(word 2,$(STEP_ARGS_$(1)))
step_args = +spike_stepped=1 $(wordlist 3,$(words $(STEP_ARGS_$(1))),$(STEP_ARGS_$(1)))

UNIT_TESTS += $(STEP_TESTS)

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(STEP_TESTS))): $(TEST_OUT)/%/result: \
        $(PROGS_DIR)/$$(call step_prog,$$*).elf $(PROGS_DIR)/$$(call step_prog,$$*).step.spike.log \
        $(HARNESS_LIB).so $(TB_SV) $(TB_SVH)
	$(call run_test,$*,$(call step_file,$*).elf,$(call step_file,$*).step.spike.log,$(call step_seed,$*),$(call step_args,$*),)
	$(if $(TEST_POST_$*),@$(TEST_POST_$*) $* $(TEST_OUT)/$*)
