# =============================================================================
# formal.mk : free-list and FTQ proofs
# =============================================================================

FORMAL_DIR     := $(ROOT)/dv/formal
FORMAL_OUT     := $(BUILD)/formal
FORMAL_SBY     ?= sby
FORMAL_TIMEOUT ?= 330

# The FTQ runs at four and six entries from copies of the shipped parameter file
FORMAL_FTQ_INC := $(FORMAL_OUT)/ftq_n4/lv_params.vh $(FORMAL_OUT)/ftq_n6/lv_params.vh

FORMAL_FL_TASKS  := e6_prove e8_prove e12_prove e6_cover
FORMAL_FTQ_TASKS := n4_bmc n4_cover n6_bmc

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

.PHONY: formal formal-sim

formal: $(FORMAL_FTQ_INC)
	@mkdir -p $(FORMAL_OUT)
	@status=0; \
	for task in $(FORMAL_FL_TASKS); do \
	    cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY) -f -d $(FORMAL_OUT)/fl_$$task \
	        lv_fl.sby $$task > $(FORMAL_OUT)/fl_$$task.log 2>&1 || status=1; \
	    tail -1 $(FORMAL_OUT)/fl_$$task.log; \
	done; \
	for task in $(FORMAL_FTQ_TASKS); do \
	    cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY) -f -d $(FORMAL_OUT)/ftq_$$task \
	        lv_ftq.sby $$task > $(FORMAL_OUT)/ftq_$$task.log 2>&1 || status=1; \
	    tail -1 $(FORMAL_OUT)/ftq_$$task.log; \
	done; \
	exit $$status

$(FORMAL_OUT)/ftq_n%/lv_params.vh: $(INC)/lv_params.vh
	@mkdir -p $(@D)
	sed -e 's/^\(localparam LV_FTQ_N *= *\)[0-9]*;/\1$*;/' \
	    -e 's/^\(localparam LV_FTQ_IDX_W *= *\)[0-9]*;/\13;/' $< > $@
	@grep -q 'LV_FTQ_N *= *$*;' $@ || { echo "formal: FTQ size not set"; exit 1; }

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
	exit $$status
