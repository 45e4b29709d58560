# =============================================================================
# formal.mk : free-list, FTQ and guard-tag pool proofs
# =============================================================================

FORMAL_DIR     := $(ROOT)/dv/formal
FORMAL_OUT     := $(BUILD)/formal
FORMAL_SBY     ?= sby
FORMAL_CPU     ?= 330
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS    ?= 2

# Copies of the shipped parameter file at the proof sizes
FORMAL_INC := $(FORMAL_OUT)/ftq_n4/lv_params.vh $(FORMAL_OUT)/ftq_n6/lv_params.vh \
              $(FORMAL_OUT)/tag_t4/lv_params.vh

# Tasks as file.task, longest first
FORMAL_TASKS := lv_ftq.n4_bmc lv_fl.e12_prove lv_tag.t4_prove lv_ftq_ptr.n6_pdr \
                lv_fl.e8_prove lv_ftq.n4_cover lv_fl.e6_prove lv_ftq_ptr.n4_pdr \
                lv_ftq_ptr.n6_cover lv_tag.t4_cover lv_fl.e6_cover

# Track values 0 to 7 of the six-entry list, one seed each
FORMAL_SIM_SEEDS  ?= 1 2 3 4 5 6 7 8
FORMAL_SIM_CYCLES ?= 20000
FORMAL_SIM_FILES  := $(RTL_ROOT)/ren/lv_ren_freelist.v $(FORMAL_DIR)/lv_fl_formal.sv \
                     $(FORMAL_DIR)/lv_fl_chk.sv $(FORMAL_DIR)/lv_fl_tb.sv

# FTQ checker bound into the FTQ unit testbench, one run for each traffic mode
FORMAL_FTQ_MODES  ?= s1:1 full:2 redir:3 rst:4
FORMAL_FTQ_CYCLES ?= 20000
FORMAL_FTQ_FILES   = $(wildcard $(abspath $(RTL_ROOT))/common/*.v) \
                     $(wildcard $(abspath $(RTL_ROOT))/ftq/*.v) \
                     $(wildcard $(ROOT)/dv/models/asap7/*.v) $(ROOT)/dv/unit/ftq/tb_ftq.sv \
                     $(FORMAL_DIR)/lv_ftq_formal.sv $(FORMAL_DIR)/lv_ftq_chk.sv \
                     $(FORMAL_DIR)/lv_ftq_bind.sv

# Guard-tag pool at the shipped size under random traffic
FORMAL_TAG_SEEDS  ?= 1 2 3 4
FORMAL_TAG_CYCLES ?= 40000
FORMAL_TAG_FILES   = $(abspath $(RTL_ROOT))/dec/lv_dec_tag.v $(FORMAL_DIR)/lv_tag_formal.sv \
                     $(FORMAL_DIR)/lv_tag_chk.sv $(FORMAL_DIR)/lv_tag_tb.sv

.PHONY: formal formal-sim formal-tasks

# Every task must end PASS: a proof proved, a bounded check clean to its depth
# and every cover point reached. A time-out or an error fails the target. The
# CPU limit holds for each process of a task, and the wall-clock limit is
# loose because other jobs share the machine.
formal: $(FORMAL_INC)
	@rm -rf $(FORMAL_OUT)/done
	@mkdir -p $(FORMAL_OUT)/done
	-@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-tasks
	@status=0; \
	for name in $(FORMAL_TASKS); do \
	    test -f $(FORMAL_OUT)/done/$$name || { echo "FAIL   formal $$name"; status=1; }; \
	done; \
	exit $$status

formal-tasks: $(addprefix $(FORMAL_OUT)/done/,$(FORMAL_TASKS))

$(FORMAL_OUT)/done/%:
	@file=$(basename $*); task=$(subst .,,$(suffix $*)); dir=$(FORMAL_OUT)/$${file}_$$task; \
	cd $(FORMAL_DIR) && ( ulimit -t $(FORMAL_CPU); timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY) -f -d $$dir \
	    $$file.sby $$task > $$dir.log 2>&1 ); rc=$$?; \
	mode=$$(sed -n 's/^mode //p' $$dir/config.sby 2>/dev/null); \
	depth=$$(sed -n 's/^depth //p' $$dir/config.sby 2>/dev/null); \
	case "$$mode" in prove) bound="unbounded";; *) bound="$$mode to depth $${depth:-20}";; esac; \
	read result code cpu < $$dir/status 2>/dev/null || result=ERROR; \
	if [ $$rc -eq 124 ]; then result=TIMEOUT; fi; \
	echo "formal: $* $$result, $$bound, $${cpu:-?} s"; \
	test $$rc -eq 0 && test "$$result" = PASS && touch $@

$(FORMAL_OUT)/ftq_n%/lv_params.vh: $(INC)/lv_params.vh
	@mkdir -p $(@D)
	sed -e 's/^\(localparam LV_FTQ_N *= *\)[0-9]*;/\1$*;/' \
	    -e 's/^\(localparam LV_FTQ_IDX_W *= *\)[0-9]*;/\13;/' $< > $@
	@grep -q 'LV_FTQ_N *= *$*;' $@ || { echo "formal: FTQ size not set"; exit 1; }

# Four guard tags and four checkpoints
$(FORMAL_OUT)/tag_t4/lv_params.vh: $(INC)/lv_params.vh
	@mkdir -p $(@D)
	sed -e 's/^\(localparam LV_GTAG_N *= *\)[0-9]*;/\14;/' \
	    -e 's/^\(localparam LV_GTAG_W *= *\)[0-9]*;/\12;/' \
	    -e 's/^\(localparam LV_CKPT_N *= *\)[0-9]*;/\14;/' \
	    -e 's/^\(localparam LV_CKPT_IDX_W *= *\)[0-9]*;/\12;/' $< > $@
	@test $$(grep -c 'LV_GTAG_N *= *4;\|LV_GTAG_W *= *2;\|LV_CKPT_N *= *4;\|LV_CKPT_IDX_W *= *2;' $@) -eq 4 \
	    || { echo "formal: pool size not set"; exit 1; }

# The same properties as concurrent assertions, in the simulator
formal-sim:
	@mkdir -p $(FORMAL_OUT)/sim
	@status=0; \
	for seed in $(FORMAL_SIM_SEEDS); do \
	    mkdir -p $(FORMAL_OUT)/sim/seed$$seed; \
	    cd $(FORMAL_OUT)/sim/seed$$seed && timeout 120 $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	        -I$(abspath $(INC)) $(FORMAL_SIM_FILES) $(SIM_TOP) lv_fl_tb $(SIM_SEED) $$seed \
	        +seed=$$seed +cycles=$(FORMAL_SIM_CYCLES) > sim.log 2>&1 \
	        && grep -q '^PASS' sim.log || { echo "FAIL formal-sim seed $$seed"; status=1; }; \
	    grep 'lv_fl_tb:' sim.log; \
	done; \
	for run in $(FORMAL_FTQ_MODES); do \
	    mode=$${run%%:*}; seed=$${run##*:}; \
	    mkdir -p $(FORMAL_OUT)/sim/ftq_$$mode; \
	    cd $(FORMAL_OUT)/sim/ftq_$$mode && timeout 300 $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	        -I$(abspath $(INC)) $(FORMAL_FTQ_FILES) $(SIM_TOP) tb $(SIM_SEED) $$seed \
	        +test=formal_ftq_$$mode +mode=$$mode +seed=$$seed +cycles=$(FORMAL_FTQ_CYCLES) \
	        > sim.log 2>&1 && grep -q '^PASS' sim.log \
	        || { echo "FAIL formal-sim ftq $$mode"; status=1; }; \
	    grep '^PASS\|^FAIL' sim.log; \
	done; \
	for seed in $(FORMAL_TAG_SEEDS); do \
	    mkdir -p $(FORMAL_OUT)/sim/tag$$seed; \
	    cd $(FORMAL_OUT)/sim/tag$$seed && timeout 120 $(SIM) $(SIM_FLAGS) $(SIM_TB_FLAGS) \
	        -I$(abspath $(INC)) $(FORMAL_TAG_FILES) $(SIM_TOP) lv_tag_tb $(SIM_SEED) $$seed \
	        +seed=$$seed +cycles=$(FORMAL_TAG_CYCLES) > sim.log 2>&1 \
	        && grep -q '^PASS' sim.log || { echo "FAIL formal-sim tag seed $$seed"; status=1; }; \
	    grep 'lv_tag_tb:' sim.log; \
	done; \
	exit $$status
