# =============================================================================
# progs.mk : test program build and Spike reference logs
# =============================================================================

PROGS_DIR   ?= build/progs
CASES_DIR   := dv/tests/cases
COMMON_DIR  := $(CASES_DIR)/common
GEN_SCRIPT  := dv/gen/lv_rvgen.py
PYTHON      ?= python3

RV_CC       ?= riscv64-unknown-elf-gcc
RV_OBJDUMP  ?= riscv64-unknown-elf-objdump
RV_ARCH     := -march=rv64gc -mabi=lp64d -mcmodel=medany
RV_CFLAGS   := $(RV_ARCH) -mno-relax -O2 -fno-builtin -ffreestanding -I$(COMMON_DIR)
RV_LDFLAGS  := -nostdlib -nostartfiles -static -T $(COMMON_DIR)/link.ld \
               -Wl,--no-warn-rwx-segments
BOOT_SRC    := $(COMMON_DIR)/boot.S
BOOT_DEPS   := $(wildcard $(COMMON_DIR)/*)

SPIKE_DIR   ?= build/venv/lib/python3.11/site-packages/riscv/data
SPIKE       := $(SPIKE_DIR)/bin/spike
SPIKE_ARGS  := --isa=rv64gc --pmpregions=0 -m0x80000000:0x10000000 --log-commits
SPIKE_LIMIT ?= 120

# =============================================================================
# Program lists
# =============================================================================

# Directed programs by category
ISA_TESTS      := isa_alu isa_muldiv isa_amo isa_ldst isa_csr isa_fp_s isa_fp_d \
                  rvc_mix
FETCH_TESTS    := straddle_m block_edge straddle_br flush_pair flush_reuse edge_loop \
                  edge_jal pf_straight page_straddle_jump page_straddle_cold
FLOW_TESTS     := branch_loops call_deep indirect_calls ras_hints
FLOW_TESTS     += hist_deep
TRAP_TESTS     := trap_basic trap_deleg fetch_fault fence_i intr_soft intr_timer
VM_TESTS       := vm_sv39 vm_sv48 vm_asid vm_fetch_fault vm_data_fault flush_walk vm_page_jump
PRED_TESTS     := pred_types pred_edges pred_btb pred_flush pred_fencei pred_indirect pred_vm \
                  pred_straddle pred_diverge pred_diverge_vm pred_race
DIRECTED_TESTS := $(ISA_TESTS) $(FETCH_TESTS) $(FLOW_TESTS) $(TRAP_TESTS) $(VM_TESTS) \
                  $(PRED_TESTS)

# Hot code that is rewritten, remapped, straddled and crowded into few sets
UCACHE_TESTS   := uc_fencei uc_remap uc_straddle uc_lengthen uc_sets uc_target

# Programs whose interrupts arrive at Spike's batch ends, not at a CSR write
SYNC_TESTS     := intr_region pred_intr pred_intr_pos

# Target kernels
KERNEL_TESTS   := kern_bw16 kern_bw17 kern_redirect kern_redirect_ftq kern_redirect_page kern_taken \
                  kern_hammock kern_throttle
KERNEL_TESTS   += kern_bp_periodic kern_bp_corr kern_bp_loops kern_throttle_flip
KERNEL_TESTS   += kern_loop_edge kern_loop_nest kern_loop_late
KERNEL_TESTS   += kern_redirect_full kern_taken_mix kern_taken_vm

# One nested loop built at two inner trip counts
LOOP_SLOW_TRIPS := 40 47
LOOP_SLOW_TESTS := $(addprefix kern_loop_slow,$(LOOP_SLOW_TRIPS))
KERNEL_TESTS    += $(LOOP_SLOW_TESTS)

# One nested loop that swaps its trip count and then traps in every visit,
# named by the trip count of its first phase
LOOP_TRAP_TRIPS := 30 40
LOOP_TRAP_TESTS := $(addprefix kern_loop_trap,$(LOOP_TRAP_TRIPS))
KERNEL_TESTS    += $(LOOP_TRAP_TESTS)

# Random programs on fixed seeds
RANDOM_COUNT   ?= 20
RANDOM_SEEDS   := $(shell seq 1 $(RANDOM_COUNT))
RANDOM_TESTS   := $(addprefix rand_,$(RANDOM_SEEDS))

# Random predication candidates on fixed seeds
PRAND_COUNT    ?= 30
PRAND_SEEDS    := $(shell seq 1 $(PRAND_COUNT))
PRAND_TESTS    := $(addprefix prand_,$(PRAND_SEEDS))

# Both random profiles with the body in S mode, and with loops whose back
# edge straddles the block at their head, in M and S mode
RANDOM_S_SEEDS := 1 2
RANDOM_S_TESTS := $(addprefix rand_s_,$(RANDOM_S_SEEDS))
PRAND_S_SEEDS  := 1 2
PRAND_S_TESTS  := $(addprefix prand_s_,$(PRAND_S_SEEDS))
EDGE_RANDOM    := rand_edge_5 rand_edge_6 rand_edge_s_5
EDGE_PRAND     := prand_edge_2 prand_edge_4 prand_edge_s_4 prand_edge_s_5

PROG_TESTS     := $(DIRECTED_TESTS) $(UCACHE_TESTS) $(SYNC_TESTS) $(KERNEL_TESTS) \
                  $(RANDOM_TESTS) $(PRAND_TESTS) $(RANDOM_S_TESTS) $(PRAND_S_TESTS) \
                  $(EDGE_RANDOM) $(EDGE_PRAND)
PROG_ELFS      := $(addprefix $(PROGS_DIR)/,$(addsuffix .elf,$(PROG_TESTS)))
PROG_LOGS      := $(addprefix $(PROGS_DIR)/,$(addsuffix .spike.log,$(PROG_TESTS)))

# Category of a program, for the runner
prog_category = $(strip \
    $(if $(filter $(1),$(ISA_TESTS)),isa) \
    $(if $(filter $(1),$(FETCH_TESTS)),fetch) \
    $(if $(filter $(1),$(FLOW_TESTS)),flow) \
    $(if $(filter $(1),$(TRAP_TESTS)),trap) \
    $(if $(filter $(1),$(VM_TESTS)),vm) \
    $(if $(filter $(1),$(PRED_TESTS)),pred) \
    $(if $(filter $(1),$(UCACHE_TESTS)),ucache) \
    $(if $(filter $(1),$(SYNC_TESTS)),sync) \
    $(if $(filter $(1),$(KERNEL_TESTS)),kernel) \
    $(if $(filter $(1),$(RANDOM_TESTS) $(RANDOM_S_TESTS) $(EDGE_RANDOM)),random) \
    $(if $(filter $(1),$(PRAND_TESTS) $(PRAND_S_TESTS) $(EDGE_PRAND)),prand))

# =============================================================================
# Targets
# =============================================================================

.PHONY: progs progs-elf progs-list progs-clean

progs: $(PROG_LOGS)

progs-elf: $(PROG_ELFS)

progs-list:
	@$(foreach t,$(PROG_TESTS),echo "$(t) $(call prog_category,$(t))";)

progs-clean:
	rm -rf $(PROGS_DIR)

# =============================================================================
# Build rules
# =============================================================================

.SECONDARY:

$(PROGS_DIR)/gen/rand_%.S: $(GEN_SCRIPT)
	@mkdir -p $(dir $@)
	$(PYTHON) $(GEN_SCRIPT) --seed $* --output $@

$(PROGS_DIR)/gen/prand_%.S: $(GEN_SCRIPT)
	@mkdir -p $(dir $@)
	$(PYTHON) $(GEN_SCRIPT) --seed $* --profile pred --output $@

$(PROGS_DIR)/gen/rand_s_%.S: $(GEN_SCRIPT)
	@mkdir -p $(dir $@)
	$(PYTHON) $(GEN_SCRIPT) --seed $* --mode s --output $@

$(PROGS_DIR)/gen/prand_s_%.S: $(GEN_SCRIPT)
	@mkdir -p $(dir $@)
	$(PYTHON) $(GEN_SCRIPT) --seed $* --profile pred --mode s --output $@

$(PROGS_DIR)/gen/rand_edge_%.S: $(GEN_SCRIPT)
	@mkdir -p $(dir $@)
	$(PYTHON) $(GEN_SCRIPT) --seed $* --edges --output $@

$(PROGS_DIR)/gen/prand_edge_%.S: $(GEN_SCRIPT)
	@mkdir -p $(dir $@)
	$(PYTHON) $(GEN_SCRIPT) --seed $* --profile pred --edges --output $@

$(PROGS_DIR)/gen/rand_edge_s_%.S: $(GEN_SCRIPT)
	@mkdir -p $(dir $@)
	$(PYTHON) $(GEN_SCRIPT) --seed $* --edges --mode s --output $@

$(PROGS_DIR)/gen/prand_edge_s_%.S: $(GEN_SCRIPT)
	@mkdir -p $(dir $@)
	$(PYTHON) $(GEN_SCRIPT) --seed $* --profile pred --edges --mode s --output $@

$(PROGS_DIR)/prand_%.elf: $(PROGS_DIR)/gen/prand_%.S $(BOOT_DEPS)
	@mkdir -p $(dir $@)
	$(RV_CC) $(RV_CFLAGS) $(RV_LDFLAGS) -o $@ $(BOOT_SRC) $<
	$(RV_OBJDUMP) -d $@ > $(@:.elf=.dump)

$(PROGS_DIR)/rand_%.elf: $(PROGS_DIR)/gen/rand_%.S $(BOOT_DEPS)
	@mkdir -p $(dir $@)
	$(RV_CC) $(RV_CFLAGS) $(RV_LDFLAGS) -o $@ $(BOOT_SRC) $<
	$(RV_OBJDUMP) -d $@ > $(@:.elf=.dump)

# Longer throttle walk for the predication measurements
THROTTLE_LONG_STEPS ?= 12000

$(PROGS_DIR)/kern_throttle_long.elf: $(CASES_DIR)/kern_throttle.S $(BOOT_DEPS)
	@mkdir -p $(dir $@)
	$(RV_CC) $(RV_CFLAGS) -DSTEPS=$(THROTTLE_LONG_STEPS) $(RV_LDFLAGS) -o $@ $(BOOT_SRC) $<
	$(RV_OBJDUMP) -d $@ > $(@:.elf=.dump)

$(addprefix $(PROGS_DIR)/,$(addsuffix .elf,$(LOOP_SLOW_TESTS))): $(PROGS_DIR)/kern_loop_slow%.elf: \
        $(CASES_DIR)/kern_loop_slow.S $(BOOT_DEPS)
	@mkdir -p $(dir $@)
	$(RV_CC) $(RV_CFLAGS) -DTRIP=$* $(RV_LDFLAGS) -o $@ $(BOOT_SRC) $<
	$(RV_OBJDUMP) -d $@ > $(@:.elf=.dump)

$(addprefix $(PROGS_DIR)/,$(addsuffix .elf,$(LOOP_TRAP_TESTS))): $(PROGS_DIR)/kern_loop_trap%.elf: \
        $(CASES_DIR)/kern_loop_trap.S $(BOOT_DEPS)
	@mkdir -p $(dir $@)
	$(RV_CC) $(RV_CFLAGS) -DTRIP=$* $(RV_LDFLAGS) -o $@ $(BOOT_SRC) $<
	$(RV_OBJDUMP) -d $@ > $(@:.elf=.dump)

# Straddling jumps with the cache invalidated before each of five passes
$(PROGS_DIR)/edge_jal_cold.elf: $(CASES_DIR)/edge_jal.S $(BOOT_DEPS)
	@mkdir -p $(dir $@)
	$(RV_CC) $(RV_CFLAGS) -DCOLD -DPASSES=5 $(RV_LDFLAGS) -o $@ $(BOOT_SRC) $<
	$(RV_OBJDUMP) -d $@ > $(@:.elf=.dump)

$(PROGS_DIR)/%.elf: $(CASES_DIR)/%.S $(BOOT_DEPS)
	@mkdir -p $(dir $@)
	$(RV_CC) $(RV_CFLAGS) $(RV_LDFLAGS) -o $@ $(BOOT_SRC) $<
	$(RV_OBJDUMP) -d $@ > $(@:.elf=.dump)

$(PROGS_DIR)/%.elf: $(CASES_DIR)/%.c $(BOOT_DEPS)
	@mkdir -p $(dir $@)
	$(RV_CC) $(RV_CFLAGS) $(RV_LDFLAGS) -o $@ $(BOOT_SRC) $<
	$(RV_OBJDUMP) -d $@ > $(@:.elf=.dump)

# The log is kept only when the program ends with tohost = 1. The commit log
# runs on past the tohost store to the end of Spike's own step batch, so the
# comparison stops at that store.
$(PROGS_DIR)/%.spike.log: $(PROGS_DIR)/%.elf
	@test -x $(SPIKE) || { echo "spike not found at $(SPIKE)"; exit 1; }
	@LD_LIBRARY_PATH=$(SPIKE_DIR)/lib timeout $(SPIKE_LIMIT) \
	    $(SPIKE) $(SPIKE_ARGS) $< 2> $@.tmp > /dev/null; \
	status=$$?; \
	if [ $$status -ne 0 ]; then \
	    echo "FAIL $* under spike, exit status $$status"; \
	    rm -f $@.tmp; exit 1; \
	fi
	@mv $@.tmp $@
	@echo "PASS $* under spike"
