# =============================================================================
# sim.mk : top-level testbench build and test runs
# =============================================================================

ROOT      ?= $(abspath .)
BUILD     ?= $(ROOT)/build
TEST_OUT  ?= $(BUILD)/tests
RTL_F     ?= $(ROOT)/rtl/lv_fe_top.f
INC       ?= $(ROOT)/rtl/include
MODELS    ?= $(wildcard $(ROOT)/dv/models/asap7/*.v)

ifndef SIM
include $(ROOT)/tools/tools.mk
endif
ifndef PROG_TESTS
include $(ROOT)/dv/progs.mk
endif

# =============================================================================
# Sources
# =============================================================================

TB_DIR      ?= $(BUILD)/tb
TB_SV       := $(ROOT)/dv/checkers/lv_port_chk.sv $(ROOT)/dv/checkers/lv_hist_chk.sv \
               $(ROOT)/dv/checkers/lv_crit_chk.sv $(ROOT)/dv/checkers/lv_thr_chk.sv \
               $(ROOT)/dv/checkers/lv_trn_chk.sv $(ROOT)/dv/checkers/lv_flag_chk.sv \
               $(ROOT)/dv/checkers/lv_rgn_chk.sv $(ROOT)/dv/unit/icache/lv_icache_chk.sv \
               $(ROOT)/dv/checkers/lv_fifo_chk.sv $(ROOT)/dv/checkers/lv_ib_chk.sv \
               $(ROOT)/dv/checkers/lv_btb_chk.sv $(ROOT)/dv/checkers/lv_bpd_chk.sv \
               $(ROOT)/dv/checkers/lv_itlb_chk.sv $(ROOT)/dv/checkers/lv_tag_chk.sv \
               $(ROOT)/dv/checkers/lv_csr_chk.sv $(ROOT)/dv/checkers/lv_rst_chk.sv \
               $(ROOT)/dv/checkers/lv_cq_chk.sv $(ROOT)/dv/checkers/lv_tq_chk.sv \
               $(ROOT)/dv/checkers/lv_fb_chk.sv $(ROOT)/dv/checkers/lv_hs_chk.sv \
               $(ROOT)/dv/checkers/lv_ras_chk.sv $(ROOT)/dv/checkers/lv_rec_chk.sv \
               $(ROOT)/dv/checkers/lv_rest_chk.sv $(ROOT)/dv/checkers/lv_report_chk.sv \
               $(ROOT)/dv/checkers/lv_copy_chk.sv $(ROOT)/dv/checkers/lv_loop_chk.sv \
               $(ROOT)/dv/harness/pd_monitor.sv \
               $(ROOT)/dv/harness/flush_monitor.sv \
               $(ROOT)/dv/tb/lv_tb.sv

# The throttle's observation point is probed in builds that have the unit,
# and so is the FTQ occupancy, from the same FTQ signals as cover point CP10
COVER_OBS_SV := $(if $(wildcard $(ROOT)/rtl/thr/lv_thr.v),$(ROOT)/dv/harness/cover_monitor.sv \
                    $(ROOT)/dv/harness/ftq_monitor.sv)
TB_SV        += $(COVER_OBS_SV)
TB_INC       := $(ROOT)/dv/tb
TB_SVH       := $(TB_INC)/lv_fe_top_dut.svh
TB_RTL      ?= -F $(RTL_F) $(MODELS)
HARNESS_CPP := $(filter-out %/be_selftest.cpp,$(sort $(wildcard $(ROOT)/dv/harness/*.cpp)))
HARNESS_H   := $(wildcard $(ROOT)/dv/harness/*.h)
HARNESS_LIB := $(TB_DIR)/liblvtb
RESULT      := sh $(ROOT)/dv/tb/result.sh
PROGS_PATH   = $(if $(filter /%,$(PROGS_DIR)),$(PROGS_DIR),$(ROOT)/$(PROGS_DIR))

CXX         ?= g++
DPI_INCLUDE ?= $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
HARNESS_CXXFLAGS ?= -std=c++17 -O2 -g -fPIC -Wall -frounding-math
HARNESS_INC      := -I$(DPI_INCLUDE) -I$(ROOT)/dv/harness -I$(ROOT)/dv/tlm

# Harness and model sources are compiled once, into objects that the harness
# library and the self-tests all link
OBJ_DIR     ?= $(BUILD)/obj
cxx_objects  = $(patsubst $(ROOT)/%.cpp,$(OBJ_DIR)/%.o,$(1))

include $(ROOT)/dv/tlm/tlm.mk

$(OBJ_DIR)/%.o: $(ROOT)/%.cpp $(HARNESS_H)
	@mkdir -p $(@D)
	$(CXX) $(HARNESS_CXXFLAGS) $(HARNESS_INC) -c -o $@ $<

# The harness is built once as a shared library that every run loads
$(HARNESS_LIB).so: $(call cxx_objects,$(HARNESS_CPP))
	@mkdir -p $(dir $@)
	$(CXX) $(HARNESS_CXXFLAGS) -shared -o $@ $^

# =============================================================================
# Top-level tests
# =============================================================================

# A test runs program TEST_PROG_<name> (default: the test's own name) with
# seed TEST_SEED_<name> (default 1) and plusargs TEST_ARGS_<name>.

STRESS_ARGS := +l2_backpressure=1 +l2_latency=30 +ptw_backpressure=1 +be_stall_mode=random \
               +csr_rate=10
BURSTY_ARGS := +be_stall_mode=bursty +l2_in_order=1

STRESS_PROGS := isa_alu isa_ldst rvc_mix straddle_m branch_loops vm_sv39 rand_1 rand_2 rand_3
BURSTY_PROGS := call_deep indirect_calls rand_4
RESET_PROGS  := isa_ldst rvc_mix fence_i vm_sv39 rand_5
RINIT_PROGS  := isa_alu rand_6

# Predication programs under backpressure and with a reset inside their loops
PRED_PROGS       := $(PRED_TESTS) pred_intr pred_intr_pos
PRED_STRESS      := $(addsuffix _stress,$(PRED_PROGS))
PRED_RESET       := $(addsuffix _reset,$(PRED_PROGS))
PRED_RESET_CYCLE := 4000
TEST_RESET_pred_vm := 30000
TEST_RESET_pred_diverge_vm := 27000

STRESS_TESTS := $(addsuffix _stress,$(STRESS_PROGS))
BURSTY_TESTS := $(addsuffix _bursty,$(BURSTY_PROGS))
RESET_TESTS  := $(addsuffix _reset,$(RESET_PROGS))
RINIT_TESTS  := $(addsuffix _rinit,$(RINIT_PROGS))

$(foreach t,$(STRESS_PROGS),$(eval TEST_PROG_$(t)_stress := $(t))$(eval TEST_ARGS_$(t)_stress := $(STRESS_ARGS)))
$(foreach t,$(BURSTY_PROGS),$(eval TEST_PROG_$(t)_bursty := $(t))$(eval TEST_ARGS_$(t)_bursty := $(BURSTY_ARGS)))
$(foreach t,$(RESET_PROGS),$(eval TEST_PROG_$(t)_reset := $(t)))

# Each reset test asserts the reset right after an event on one port, so that
# port and dispatch and retirement carry traffic when it falls. The check after
# the run fails a reset that found a named port idle. isa_ldst_reset also
# checks the first cycle after the reset, so it runs without set-up writes.
REQUIRE_RESET := $(PYTHON) $(ROOT)/dv/scripts/require_reset.py
RESET_EVENT_isa_ldst := csr:600:dis,ret,csr:first:+csr_rate=30
RESET_EVENT_rvc_mix  := res:40:dis,ret,res
RESET_EVENT_fence_i  := bred:3:dis,ret,bred
RESET_EVENT_vm_sv39  := walk:2:dis,ret,ptw
RESET_EVENT_rand_5   := fill:22:dis,ret,axi

reset_field = $(word $(2),$(subst :, ,$(RESET_EVENT_$(1))))
$(foreach t,$(RESET_PROGS),\
    $(eval TEST_ARGS_$(t)_reset := +reset_event=$(call reset_field,$(t),1) \
        +reset_event_n=$(call reset_field,$(t),2) +l2_backpressure=1 \
        $(filter +%,$(call reset_field,$(t),4) $(call reset_field,$(t),5))) \
    $(eval TEST_POST_$(t)_reset := $(REQUIRE_RESET) \
        $(call reset_field,$(t),3) $(filter first,$(call reset_field,$(t),4))))
$(foreach t,$(PRED_PROGS),$(eval TEST_PROG_$(t)_stress := $(t))$(eval TEST_ARGS_$(t)_stress := $(STRESS_ARGS)))
$(foreach t,$(PRED_PROGS),$(eval TEST_PROG_$(t)_reset := $(t))$(eval TEST_ARGS_$(t)_reset := \
    +reset_at=$(or $(TEST_RESET_$(t)),$(PRED_RESET_CYCLE)) +l2_backpressure=1))
$(foreach t,$(RINIT_PROGS),$(eval TEST_PROG_$(t)_rinit := $(t))$(eval TEST_SIM_$(t)_rinit := $(SIM_RANDOM_INIT)))

# Every straddling guard of pred_straddle must open a region, also under
# backpressure and with a reset inside its loop
STRADDLE_GUARDS                := +guard_syms=guard_one,guard_two,guard_three,guard_back
TEST_ARGS_pred_straddle        := $(STRADDLE_GUARDS)
TEST_ARGS_pred_straddle_stress += $(STRADDLE_GUARDS)
TEST_ARGS_pred_straddle_reset  += $(STRADDLE_GUARDS)

# Random programs run on their own seed
$(foreach n,$(RANDOM_SEEDS),$(eval TEST_SEED_rand_$(n) := $(n)))
$(foreach n,$(PRAND_SEEDS),$(eval TEST_SEED_prand_$(n) := $(n)))
$(foreach n,$(RANDOM_S_SEEDS),$(eval TEST_SEED_rand_s_$(n) := $(n)))
$(foreach n,$(PRAND_S_SEEDS),$(eval TEST_SEED_prand_s_$(n) := $(n)))
$(foreach t,$(EDGE_RANDOM) $(EDGE_PRAND),$(eval TEST_SEED_$(t) := $(lastword $(subst _, ,$(t)))))

# Target measurements. kern_taken runs its chain of 8 jumps (L0 hits) first
# and its chain of 64 jumps (main BTB hits) second. The first window lies in
# the first chain and the second window in the second, each with its own
# bound. The 0.01 margin covers the cycles cut at the window edges.
TEST_ARGS_kern_bw16  := +min_dispatch_bw=4.5 +perf_warmup=2000
TEST_ARGS_kern_bw17  := +perf_warmup=2000
TEST_ARGS_kern_taken := +max_taken_bubbles=0.01 +perf_warmup=2000 +perf_end=15000 \
                        +max_taken_bubbles2=1.01 +perf2_warmup=18000 +perf2_end=40000

# kern_taken_mix runs the same two bounds on chains of compressed jumps,
# always-taken branches of both lengths, calls, returns, a block with a
# never-taken branch before its jump and a 32-bit target across a line end.
# Its first chain retires 18,000 instructions and its second 26,000.
TEST_ARGS_kern_taken_mix := +max_taken_bubbles=0.01 +perf_warmup=2000 +perf_end=15000 \
                            +max_taken_bubbles2=1.01 +perf2_warmup=21000 +perf2_end=43000

# kern_taken_vm runs the same groups in U mode under Sv39. Its first chain
# retires from about 1,700 to 19,700 instructions and its second from
# 19,900 to 45,900.
TEST_ARGS_kern_taken_vm  := +max_taken_bubbles=0.01 +perf_warmup=4000 +perf_end=17000 \
                            +max_taken_bubbles2=1.01 +perf2_warmup=23000 +perf2_end=44000

# Cold straight-line code with every fill taking PF_LATENCY cycles. Probes
# must be counted, more than three fills be in flight at once, and a line be
# dispatched every PF_LATENCY / 3 cycles on average. Random control-register
# requests are off, so that no write reaches CNT_IC_PREFETCH.
PF_LATENCY            := 200
TEST_ARGS_pf_straight := +l2_latency=$(PF_LATENCY) +csr_rate=0
TEST_SIM_pf_straight  := $(ROOT)/dv/scripts/prefetch_probe.sv
TEST_POST_pf_straight := $(PYTHON) $(ROOT)/dv/scripts/require_prefetch.py $(PF_LATENCY) \
                         $(PROGS_PATH)/pf_straight.dump

# =============================================================================
# Predication sweeps and measurements
# =============================================================================

# Every sweep point runs the smoke subset with predication enabled. Sizes are
# parameters of the testbench top, control fields are plusargs.
SWEEP_PROGS  := kern_hammock prand_1
SWEEP_ENABLE := +ctl_pred_en=1

SWEEP_PARAM_POINTS := crit32:CRIT_N=32 crit256:CRIT_N=256 tage2:TAGE_NUM=2 tage5:TAGE_NUM=5
SWEEP_ARG_POINTS   := body8:+ctl_body_max=8 body20:+ctl_body_max=20 \
                      epoch4k:+ctl_epoch_len=0 epoch64k:+ctl_epoch_len=4

# The shipped point (CRIT_N 128, TAGE_NUM 8, a body limit of 32) is the reset
# state, in which predication is on, so the plain runs of the subset carry it
# and must open a region too
SWEEP_SHIPPED := $(SWEEP_PROGS)

sweep_name   = $(word 1,$(subst :, ,$(1)))
sweep_value  = $(word 2,$(subst :, ,$(1)))
SWEEP_POINTS := $(foreach p,$(SWEEP_PARAM_POINTS) $(SWEEP_ARG_POINTS),$(call sweep_name,$(p)))
SWEEP_TESTS  := $(foreach p,$(SWEEP_POINTS),$(addprefix sweep_$(p)_,$(SWEEP_PROGS)))

# With two or five tagged components prand_1 can open no region, so those points
# also run prand_2
SWEEP_PROGS_tage2 := prand_2
SWEEP_PROGS_tage5 := prand_2
SWEEP_TESTS  += $(addprefix sweep_tage2_,$(SWEEP_PROGS_tage2))
SWEEP_TESTS  += $(addprefix sweep_tage5_,$(SWEEP_PROGS_tage5))

# A sweep point that opened no region fails
REQUIRE_REGIONS := $(PYTHON) $(ROOT)/dv/scripts/require_regions.py
$(foreach t,$(SWEEP_TESTS) $(SWEEP_SHIPPED),$(eval TEST_POST_$(t) := $(REQUIRE_REGIONS)))

$(foreach p,$(SWEEP_PARAM_POINTS),$(foreach t,$(SWEEP_PROGS) $(SWEEP_PROGS_$(call sweep_name,$(p))),\
    $(eval TEST_PROG_sweep_$(call sweep_name,$(p))_$(t) := $(t)) \
    $(eval TEST_SEED_sweep_$(call sweep_name,$(p))_$(t) := $(call test_seed,$(t))) \
    $(eval TEST_ARGS_sweep_$(call sweep_name,$(p))_$(t) := $(SWEEP_ENABLE)) \
    $(eval TEST_SIM_sweep_$(call sweep_name,$(p))_$(t) := $(SIM_PARAM) $(call sweep_value,$(p)))))
$(foreach p,$(SWEEP_ARG_POINTS),$(foreach t,$(SWEEP_PROGS),\
    $(eval TEST_PROG_sweep_$(call sweep_name,$(p))_$(t) := $(t)) \
    $(eval TEST_SEED_sweep_$(call sweep_name,$(p))_$(t) := $(call test_seed,$(t))) \
    $(eval TEST_ARGS_sweep_$(call sweep_name,$(p))_$(t) := $(SWEEP_ENABLE) $(call sweep_value,$(p)))))

# The first epoch after reset is an off epoch, so the 64K point runs programs
# that retire more than two epochs (about 150,000 instructions) and reach the
# first pair update
EPOCH_LONG_PASSES := 10
EPOCH_LONG_SCALE  := 4
TEST_PROG_sweep_epoch64k_kern_hammock := kern_hammock_long
TEST_PROG_sweep_epoch64k_prand_1      := prand_1_x$(EPOCH_LONG_SCALE)

$(PROGS_DIR)/kern_hammock_long.elf: $(CASES_DIR)/kern_hammock.S $(BOOT_DEPS)
	@mkdir -p $(dir $@)
	$(RV_CC) $(RV_CFLAGS) -DPASSES=$(EPOCH_LONG_PASSES) $(RV_LDFLAGS) -o $@ $(BOOT_SRC) $<
	$(RV_OBJDUMP) -d $@ > $(@:.elf=.dump)

$(PROGS_DIR)/gen/prand_1_x$(EPOCH_LONG_SCALE).S: $(GEN_SCRIPT)
	@mkdir -p $(dir $@)
	$(PYTHON) $(GEN_SCRIPT) --seed 1 --profile pred --pass-scale $(EPOCH_LONG_SCALE) --output $@

# Benefit and throttle protection, each kernel with predication on and off.
# The throttle window covers the hammock walk of kern_throttle_long alone.
PRED_MEASURE := kern_hammock_pred_on kern_hammock_pred_off kern_throttle_pred_on \
                kern_throttle_pred_off
HAMMOCK_WARMUP  := 15000
HAMMOCK_WINDOW  := +perf_warmup=$(HAMMOCK_WARMUP)
THROTTLE_WINDOW := +perf_warmup=40000 +perf_end=196000

TEST_PROG_kern_hammock_pred_on   := kern_hammock
TEST_ARGS_kern_hammock_pred_on   := +ctl_pred_en=1 $(HAMMOCK_WINDOW)
TEST_PROG_kern_hammock_pred_off  := kern_hammock
TEST_ARGS_kern_hammock_pred_off  := +ctl_pred_en=0 $(HAMMOCK_WINDOW)
TEST_PROG_kern_throttle_pred_on  := kern_throttle_long
TEST_ARGS_kern_throttle_pred_on  := +ctl_pred_en=1 $(THROTTLE_WINDOW) +max_cycles=4000000
TEST_PROG_kern_throttle_pred_off := kern_throttle_long
TEST_ARGS_kern_throttle_pred_off := +ctl_pred_en=0 $(THROTTLE_WINDOW) +max_cycles=4000000

# Each target is a test of the regression, checked once both runs of its pair
# have passed. The bounds are the requirements' targets, as fractions: at least
# 40% fewer flushes (and fewer cycles), and at most 3% more cycles.
PRED_CHECKS   := measure_pred_benefit measure_throttle
MEASURE_TESTS := $(PRED_MEASURE) $(PRED_CHECKS)
PRED_CHECK_measure_pred_benefit := benefit 0.40
PRED_PAIR_measure_pred_benefit  := kern_hammock_pred_on kern_hammock_pred_off
PRED_CHECK_measure_throttle     := throttle 0.03
PRED_PAIR_measure_throttle      := kern_throttle_pred_on kern_throttle_pred_off

# Causes of the flushes left on kern_hammock, from the port trace and a probe
# of the p2 guard conditions. The epoch is the reset epoch length.
CAUSE_TESTS  := kern_hammock_causes_on kern_hammock_causes_off
CAUSE_EPOCH  := 16384
CAUSE_TRACE  := +trace_start=1 +trace_end=100000000
FLUSH_PROBE  := $(ROOT)/dv/scripts/flush_probe.sv
TEST_PROG_kern_hammock_causes_on  := kern_hammock
TEST_ARGS_kern_hammock_causes_on  := +ctl_pred_en=1 $(HAMMOCK_WINDOW) $(CAUSE_TRACE)
TEST_SIM_kern_hammock_causes_on   := $(FLUSH_PROBE)
TEST_PROG_kern_hammock_causes_off := kern_hammock
TEST_ARGS_kern_hammock_causes_off := +ctl_pred_en=0 $(HAMMOCK_WINDOW) $(CAUSE_TRACE)
TEST_SIM_kern_hammock_causes_off  := $(FLUSH_PROBE)
# Every return and swap after its first four resolutions must take its target
# from the return stack without a mispredict
TEST_ARGS_ras_hints       := +max_ras_mispredicts=0

# Direction accuracy after warm-up, in mispredictions per thousand retired
# conditional branches. The correlated kernel's random branch alone costs
# about 4.1, so its bound adds 1.5 to that.
BP_WARMUP_kern_bp_periodic := 10400
BP_WARMUP_kern_bp_loops    := 16600
BP_WARMUP_kern_bp_corr     := 18900
TEST_ARGS_kern_bp_periodic := +perf_warmup=$(BP_WARMUP_kern_bp_periodic) +max_cond_mpki=10
TEST_ARGS_kern_bp_loops    := +perf_warmup=$(BP_WARMUP_kern_bp_loops) +max_cond_mpki=10
TEST_ARGS_kern_bp_corr     := +perf_warmup=$(BP_WARMUP_kern_bp_corr) +max_cond_mpki=5.6

# Loop back edges in the block of the program end, whose jump never retires
BP_WARMUP_kern_loop_edge := 6800
BP_WARMUP_kern_loop_nest := 4400
TEST_ARGS_kern_loop_edge := +perf_warmup=$(BP_WARMUP_kern_loop_edge) +max_cond_mpki=10
TEST_ARGS_kern_loop_nest := +perf_warmup=$(BP_WARMUP_kern_loop_nest) +max_cond_mpki=10

# The nested loop of kern_loop_slow under a back end that resolves branches
# in random order and retires about 3.2 micro-ops a cycle, fewer than the
# loop dispatches, predication off. The window of 40,000 instructions ends a
# few thousand before the program does.
LOOP_SLOW_ARGS := +ctl_pred_en=0 +be_res_mode=random +be_ret_mode=random \
                  +perf_warmup=20000 +perf_end=60000 +max_cond_mpki=10
$(foreach t,$(LOOP_SLOW_TESTS),$(eval TEST_ARGS_$(t) := $(LOOP_SLOW_ARGS)))
# Under seed 1 the 40-trip run fills the training queue in no block of its
# window. Seed 7 drops 8 blocks there, as seed 1 does 11 for 47 trips.
TEST_SEED_kern_loop_slow40 := 7

# The loop of kern_loop_trap under the same back end. Its second phase starts
# near 38,000 retired instructions (50,000 with 40 trips first), so the
# window lies in the phase with a trap in every visit and ends about 6,000
# before the program does.
LOOP_TRAP_ARGS := +ctl_pred_en=0 +be_res_mode=random +be_ret_mode=random \
                  +perf_warmup=80000 +perf_end=120000 +max_cond_mpki=10
$(foreach t,$(LOOP_TRAP_TESTS),$(eval TEST_ARGS_$(t) := $(LOOP_TRAP_ARGS)))

# The 40-trip run on a second seed, on which its exit misses the bound
LOOP_TRAP_SEEDED := kern_loop_trap40_seed2
TEST_PROG_kern_loop_trap40_seed2 := kern_loop_trap40
TEST_SEED_kern_loop_trap40_seed2 := 2
TEST_ARGS_kern_loop_trap40_seed2 := $(LOOP_TRAP_ARGS)

# A loop block that the aligner takes in its own p2 cycle, after a rest fetch.
# The run must see p2 cut such a block at least 100 times.
BP_WARMUP_kern_loop_late := 2000
TEST_ARGS_kern_loop_late := +perf_warmup=$(BP_WARMUP_kern_loop_late) +max_cond_mpki=10
TEST_SIM_kern_loop_late  := $(ROOT)/dv/scripts/late_p2_probe.sv
TEST_POST_kern_loop_late := $(PYTHON) $(ROOT)/dv/scripts/require_late_p2.py 100

# The same kernels with a probe of every trained conditional slot, for the
# breakdown of their mispredictions by branch and cause
BP_CAUSE_PROGS := kern_bp_periodic kern_bp_corr
BP_CAUSE_TESTS := $(addsuffix _causes,$(BP_CAUSE_PROGS))
BP_PROBE       := $(ROOT)/dv/scripts/bp_probe.sv
$(foreach t,$(BP_CAUSE_PROGS),$(eval TEST_PROG_$(t)_causes := $(t)) \
    $(eval TEST_ARGS_$(t)_causes := +perf_warmup=$(BP_WARMUP_$(t))) \
    $(eval TEST_SIM_$(t)_causes := $(BP_PROBE)))

# A straddling conditional branch keeps its slot and trains like any other, so
# no predecode redirect at a straddling instruction is left once the first of
# the three passes (8,600 retired instructions) has trained the branches
TEST_ARGS_straddle_br := +perf_warmup=8700 +max_pd_straddle=0

# Epoch pairs of 8,192 instructions with slow loads of 20, 3, 3 and 20 cycles.
# Predication of the hammock pays at 3 cycles and costs at 20, so its entry
# must step back to neutral from both sides (LG>N and LB>N).
TEST_ARGS_kern_throttle_flip := +ctl_epoch_len=0 +slow_latency=20 +slow_schedule=8192:3,24576:20
TEST_POST_kern_throttle_flip := $(PYTHON) $(ROOT)/dv/scripts/require_cover.py CP31 'LG>N,LB>N'

# Flushes that meet fetch in flight. flush_walk sweeps a mispredicted jump and
# a trap over the faulting walk of the page after them, and meets a page fault
# from the ITLB with a predecode redirect. flush_pair sweeps a trap over the
# cycles after a flushing resolution. Each run must reach the meetings it was
# written for.
REQUIRE_COVER         := $(PYTHON) $(ROOT)/dv/scripts/require_cover.py
TEST_POST_flush_walk  := $(REQUIRE_COVER) CP33 'RES.walk,RES.wpf,RES.latepf,BE.walk,BE.wpf,BE.latepf,PD.flt'
TEST_POST_flush_pair  := $(REQUIRE_COVER) CP34 'RES>BE,P2>BE'

# Redirects to the straddling jumps on the last halfword of a page in
# kern_redirect_page, timed from the port trace against the bound of the
# interface specification. Each target needs 100 samples.
TEST_ARGS_kern_redirect_page := +trace_start=1 +trace_end=100000000
TEST_POST_kern_redirect_page := $(PYTHON) $(ROOT)/dv/scripts/require_redirects.py 9 \
                                80007ffe,80009ffe 100

# Redirects at a branch that waits for a slow load while the FTQ fills, in
# M, S and U mode, to compressed and line-straddling targets. Predication is
# off, so that no branch becomes a guard. Each class needs 20 samples, 40
# with translation, and 20 must find the FTQ full.
REQUIRE_CLASSES                := $(PYTHON) $(ROOT)/dv/scripts/require_redirect_classes.py
TEST_ARGS_kern_redirect_full   := +ctl_pred_en=0 +slow_latency=400
TEST_POST_kern_redirect_full   := $(REQUIRE_CLASSES) m:20 s:20 u:20 vm:40 rvc:20 line:20 ftq48:20

# edge_jal and two random programs with slow fills. edge_jal_cold also
# invalidates the cache before every pass, so that the block after each jump's
# target runs into a line being filled.
SLOW_FILL_ARGS          := +l2_latency=100 +l2_jitter=50
SLOW_FILL_PROGS         := rand_2 prand_2
FILL_TESTS              := edge_jal_cold $(addsuffix _slowfill,$(SLOW_FILL_PROGS))
TEST_ARGS_edge_jal_cold := +l2_latency=100
$(foreach t,$(SLOW_FILL_PROGS),$(eval TEST_PROG_$(t)_slowfill := $(t)) \
    $(eval TEST_SEED_$(t)_slowfill := $(TEST_SEED_$(t))) \
    $(eval TEST_ARGS_$(t)_slowfill := $(SLOW_FILL_ARGS)))

# Divergence programs, with their stress and reset runs. Epochs of 4,096
# instructions let regions open from the first on epoch, and the learner's
# window of 8 lets pred_diverge_vm's type 3 candidate fail its first watch
# before the loop comes round. Each run must reach the end rules it names and
# a divergence flush with a younger region in flight (C3).
REQUIRE_ENDS                 := $(PYTHON) $(ROOT)/dv/scripts/require_ends.py
DIVERGE_PROGS                := pred_diverge pred_diverge_vm
DIVERGE_ARGS_pred_diverge    := +ctl_epoch_len=0
DIVERGE_ARGS_pred_diverge_vm := +ctl_epoch_len=0 +ctl_learn_win=8
DIVERGE_ENDS_pred_diverge    := E1,E2,E4,E5,C3
DIVERGE_ENDS_pred_diverge_vm := E2,E3,C3
$(foreach p,$(DIVERGE_PROGS),$(foreach t,$(p) $(p)_stress $(p)_reset,\
    $(eval TEST_ARGS_$(t) += $(DIVERGE_ARGS_$(p))) \
    $(eval TEST_POST_$(t) := $(REQUIRE_ENDS) $(DIVERGE_ENDS_$(p)))))

# Relearned hammocks. Each run must see a learner write end an open region
# (K), one in the cycle after the region opened (K1), and one that drops the
# jumper flag of a jumper block (KJ). Epochs of 4,096 instructions let
# regions open from the first on epoch, and a learner window of 8 keeps the
# type 3 candidates of the short passes from rule W2.
RACE_ARGS := +ctl_epoch_len=0 +ctl_learn_win=8
$(foreach t,pred_race pred_race_stress pred_race_reset,\
    $(eval TEST_ARGS_$(t) += $(RACE_ARGS)) \
    $(eval TEST_POST_$(t) := $(REQUIRE_COVER) CP48 'K,K1,KJ'))

# uc_fencei must keep reaching predecode reports on a joined straddler whose
# checked block p2 fetches again in the check cycle. The corner depends on the
# back end's random draws: on the current RTL seeds 1 to 4 withdraw no report
# and seed 5 withdraws 27.
TEST_SEED_uc_fencei := 5
TEST_POST_uc_fencei := $(PYTHON) $(ROOT)/dv/scripts/require_withdrawn.py 5

# Some hot-code programs under backpressure, with a reset inside their hot
# loops and from a random initial state of the block. The variants are kept to
# a few programs to hold the CPU time of the regression.
UCACHE_STRESS      := $(addsuffix _stress,uc_remap uc_straddle uc_sets)
UCACHE_RESET       := $(addsuffix _reset,uc_fencei uc_remap)
UCACHE_RINIT       := $(addsuffix _rinit,uc_lengthen)
UCACHE_RESET_CYCLE := 12000
TEST_RESET_uc_remap := 30000
$(foreach t,$(UCACHE_STRESS:_stress=),$(eval TEST_PROG_$(t)_stress := $(t))$(eval TEST_ARGS_$(t)_stress := $(STRESS_ARGS)))
$(foreach t,$(UCACHE_RESET:_reset=),$(eval TEST_PROG_$(t)_reset := $(t))$(eval TEST_ARGS_$(t)_reset := \
    +reset_at=$(or $(TEST_RESET_$(t)),$(UCACHE_RESET_CYCLE)) +l2_backpressure=1))
$(foreach t,$(UCACHE_RINIT:_rinit=),$(eval TEST_PROG_$(t)_rinit := $(t))$(eval TEST_SIM_$(t)_rinit := $(SIM_RANDOM_INIT)))

TOP_TESTS := $(PROG_TESTS) $(STRESS_TESTS) $(BURSTY_TESTS) $(RESET_TESTS) \
             $(RINIT_TESTS) $(PRED_STRESS) $(PRED_RESET) $(UCACHE_STRESS) $(UCACHE_RESET) \
             $(UCACHE_RINIT) $(SWEEP_TESTS) $(FILL_TESTS) $(LOOP_TRAP_SEEDED)
RUN_TESTS := $(TOP_TESTS) $(PRED_MEASURE) $(CAUSE_TESTS) $(BP_CAUSE_TESTS)

test_prog = $(or $(TEST_PROG_$(1)),$(1))
test_seed = $(or $(TEST_SEED_$(1)),1)
test_elf  = $(PROGS_PATH)/$(call test_prog,$(1)).elf
test_log  = $(PROGS_PATH)/$(call test_prog,$(1)).spike.log

# One run: name, ELF file, Spike log, seed, plusargs, extra simulator options.
# The time file holds the start and end in seconds, then the shell's own CPU
# time and that of the simulator, as times(1) prints them.
define run_test
	@mkdir -p $(TEST_OUT)/$(1)
	@cd $(ROOT) && start=$$(date +%s) && \
	$(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) $(6) -I$(INC) -I$(TB_INC) $(TB_RTL) $(TB_SV) \
	    $(SIM_DPI_LIB) $(HARNESS_LIB) $(SIM_TOP) tb $(SIM_SEED) $(4) +test=$(1) \
	    +elf=$(2) +spike_log=$(3) +seed=$(4) $(5) \
	    > $(TEST_OUT)/$(1)/sim.log 2>&1; \
	status=$$?; \
	{ echo "$$start $$(date +%s)"; times; } > $(TEST_OUT)/$(1)/time; \
	$(RESULT) $(1) $(TEST_OUT)/$(1)/sim.log $$status > $(TEST_OUT)/$(1)/result; \
	status=$$?; cat $(TEST_OUT)/$(1)/result; exit $$status
endef

.SECONDEXPANSION:

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(RUN_TESTS))): $(TEST_OUT)/%/result: \
    $(PROGS_DIR)/$$(call test_prog,$$*).elf $(PROGS_DIR)/$$(call test_prog,$$*).spike.log \
    $(HARNESS_LIB).so $(TB_SV) $(TB_SVH)
	$(call run_test,$*,$(call test_elf,$*),$(call test_log,$*),$(call test_seed,$*),$(TEST_ARGS_$*),$(TEST_SIM_$*))
	$(if $(TEST_POST_$*),@$(TEST_POST_$*) $* $(TEST_OUT)/$*)

$(addprefix $(TEST_OUT)/,$(addsuffix /result,$(PRED_CHECKS))): $(TEST_OUT)/%/result: \
    $$(addprefix $(TEST_OUT)/,$$(addsuffix /result,$$(PRED_PAIR_$$*))) $(ROOT)/dv/scripts/pred_measure.py
	@mkdir -p $(@D)
	@$(PYTHON) $(ROOT)/dv/scripts/pred_measure.py $* $(PRED_CHECK_$*) $(TEST_OUT) $(PRED_PAIR_$*) \
	    > $(@D)/sim.log 2>&1; \
	$(RESULT) $* $(@D)/sim.log $$? > $@; \
	status=$$?; grep '^MEASURE' $(@D)/sim.log; cat $@; exit $$status

# =============================================================================
# One test from the command line
# =============================================================================

# make sim TEST=isa_alu SEED=3 PLUSARGS="+reset_at=500" NAME=isa_alu_reset
TEST      ?= isa_alu
NAME      ?= $(TEST)
ELF       ?= $(PROGS_DIR)/$(TEST).elf
SPIKE_LOG ?= $(PROGS_DIR)/$(TEST).spike.log
SEED      ?= 1
PLUSARGS  ?=

.PHONY: sim tb-lib top-tests-list

sim: $(ELF) $(SPIKE_LOG) $(HARNESS_LIB).so
	$(call run_test,$(NAME),$(abspath $(ELF)),$(abspath $(SPIKE_LOG)),$(SEED),$(PLUSARGS),)

tb-lib: $(HARNESS_LIB).so

top-tests-list:
	@$(foreach t,$(RUN_TESTS),echo "$(t) $(call test_prog,$(t)) $(call test_seed,$(t)) $(TEST_ARGS_$(t)) $(TEST_SIM_$(t))";)

# =============================================================================
# Verilator build of the same testbench, for line and branch coverage
# =============================================================================

VERILATOR      ?= verilator
VL_DIR         ?= $(TB_DIR)/verilator
VL_COVERAGE    ?=
VL_FLAGS       ?= --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                  --top-module tb -j 0 $(VL_COVERAGE)
VL_CXXFLAGS    ?= -std=c++17 -O2 -frounding-math -I$(ROOT)/dv/harness

.PHONY: vl-build vl-sim

$(VL_DIR)/Vtb: $(HARNESS_CPP) $(HARNESS_H) $(TB_SV) $(TB_SVH)
	@mkdir -p $(VL_DIR)
	cd $(ROOT) && $(VERILATOR) $(VL_FLAGS) -I$(INC) -I$(TB_INC) $(TB_RTL) $(TB_SV) $(HARNESS_CPP) \
	    -CFLAGS "$(VL_CXXFLAGS)" -Mdir $(VL_DIR) > $(VL_DIR)/build.log 2>&1 \
	    || { tail -40 $(VL_DIR)/build.log; exit 1; }

vl-build: $(VL_DIR)/Vtb

vl-sim: $(ELF) $(SPIKE_LOG) $(VL_DIR)/Vtb
	@mkdir -p $(TEST_OUT)/$(NAME)
	@cd $(ROOT) && $(VL_DIR)/Vtb +test=$(NAME) +elf=$(abspath $(ELF)) \
	    +spike_log=$(abspath $(SPIKE_LOG)) +seed=$(SEED) $(PLUSARGS) \
	    +verilator+seed+$(SEED) +verilator+coverage+file+$(TEST_OUT)/$(NAME)/coverage.dat \
	    > $(TEST_OUT)/$(NAME)/vl.log 2>&1; \
	$(RESULT) $(NAME) $(TEST_OUT)/$(NAME)/vl.log $$? > $(TEST_OUT)/$(NAME)/result; \
	status=$$?; cat $(TEST_OUT)/$(NAME)/result; exit $$status
