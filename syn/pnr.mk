# =============================================================================
# pnr.mk : unit layout, netlist equivalence and gate-level checks
# =============================================================================

PNR_BUILD   ?= $(SYN_ROOT)/build/pnr
NUM_CORES   ?= 4
PNR_REPORT   = $(PYTHON) $(SYN_ROOT)/syn/pnr_report.py
PNR_CONFIG   = $(SYN_ROOT)/syn/config.mk

# Unchanged units first, then the rest
PNR_UNITS   ?= lv_itlb lv_crit lv_conv lv_thr lv_csr lv_csr_evt lv_dec \
               lv_align lv_pred lv_ren lv_btb lv_bpd lv_icache lv_ftq

# One unit when UNIT is given, every unit in turn otherwise
PNR_LIST     = $(if $(filter command line environment,$(origin UNIT)),$(UNIT),$(PNR_UNITS))

PNR_DIR      = $(PNR_BUILD)/$(UNIT)
PNR_RESULTS  = $(PNR_DIR)/results/asap7/$(UNIT)/base
PNR_FLOW     = $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(PNR_CONFIG) UNIT=$(UNIT) PNR_BUILD=$(PNR_BUILD) \
               WORK_HOME=$(PNR_DIR) NUM_CORES=$(NUM_CORES) OPENROAD_EXE=$(PNR_EXE) \
               LV_ROOT=$(SYN_ROOT) $(PNR_TOOL_VARS) $(PNR_FLOW_VARS) \
               -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-unit pnr-synth pnr-layout pnr-report pnr-eq pnr-summary budgets

pnr:
	@status=0; \
	for unit in $(PNR_LIST); do \
	    $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; \
	$(PNR_REPORT) summary $(PNR_BUILD) $(PNR_LIST); \
	exit $$status

# Wall seconds of one step, added to times.txt of the unit after the step, because the
# synthesis step starts by removing the unit folder
pnr_timed = start=$$(date +%s); $(MAKE) --no-print-directory pnr-$(1); status=$$?; \
            mkdir -p $(PNR_DIR); echo "$(1) $$(( $$(date +%s) - start ))" >> $(PNR_DIR)/times.txt; \
            exit $$status

# A failed step still leaves its record for the summary
pnr-unit:
	-@$(call pnr_timed,synth)
	-@$(call pnr_timed,layout)
	-@$(call pnr_timed,eq)
	$(PNR_REPORT) unit $(PNR_DIR) $(UNIT)

# Unit netlist with the stages that the equivalence checker follows
pnr-synth:
	rm -rf $(PNR_DIR)
	$(call syn_run,$(UNIT),$(UNIT_SOURCES),$(UNIT_SDC),,$(PNR_DIR)/syn/stages,$(PNR_DIR)/syn)

pnr-layout:
	mkdir -p $(PNR_RESULTS)
	cp $(PNR_DIR)/syn/$(UNIT).v $(PNR_RESULTS)/1_2_yosys.v
	cp $(UNIT_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) > $(PNR_DIR)/flow.log 2>&1 || { tail -30 $(PNR_DIR)/flow.log; exit 1; }

# Final report of an existing layout again, after a change of the report script
pnr-report:
	$(PNR_FLOW) do-6_report > $(PNR_DIR)/report.log 2>&1 || { tail -30 $(PNR_DIR)/report.log; exit 1; }
	$(PNR_REPORT) unit $(PNR_DIR) $(UNIT)

pnr-eq:
	rm -f $(PNR_DIR)/eq.status
	$(EQ_SCRIPT) $(UNIT) $(PNR_DIR)/eq $(PNR_RESULTS)/6_final.v $(PNR_DIR)/syn/stages \
	    "$(SYN_LIBS)" $(SYN_INCLUDE) $(UNIT_SOURCES)

pnr-summary:
	-$(PNR_REPORT) summary $(PNR_BUILD) $(PNR_LIST)
	$(PNR_REPORT) paths $(PNR_BUILD) $(PNR_LIST)

# =============================================================================
# Gate-level checks of the block netlist
# =============================================================================

GL_DIR      ?= $(SYN_ROOT)/build/gl
GL_NETLIST  ?= $(SYN_BUILD)/lv_fe_top/lv_fe_top.v
GL_CELLS     = $(wildcard $(SYN_PLATFORM)/verilog/stdcell/*RVT*.v) \
               $(SYN_PLATFORM)/verilog/stdcell/empty.v
GL_TEST     ?= isa_csr
GL_TB_SV     = $(SYN_ROOT)/dv/checkers/lv_port_chk.sv $(SYN_ROOT)/dv/tb/lv_tb.sv

.PHONY: gl-test gl-xreset

# The testbench sets the two size parameters of the block, which the netlist has lost, so
# they are declared again with the values that the netlist was built with.
$(GL_DIR)/lv_fe_top.v: $(GL_NETLIST)
	mkdir -p $(GL_DIR)
	sed '0,/^module lv_fe_top *(/s//module lv_fe_top #(parameter TAGE_NUM = 8, parameter CRIT_N = 128) (/' \
	    $< > $@
	grep -q 'module lv_fe_top #(parameter TAGE_NUM' $@

# One top-level test against Spike, without the checkers that probe inside the units.
# LV_GATE_LEVEL lets the testbench end without the transaction-level model, whose
# observation points the netlist lacks, and is defined by this target alone.
gl-test: $(GL_DIR)/lv_fe_top.v
	$(MAKE) --no-print-directory sim TEST=$(GL_TEST) NAME=gl_$(GL_TEST) \
	    TB_RTL="$(GL_DIR)/lv_fe_top.v $(GL_CELLS) $(MODELS)" TB_SV="$(GL_TB_SV)" \
	    SIM_FLAGS="$(SIM_FLAGS) $(SIM_GL_FLAGS) +define+LV_GATE_LEVEL"

gl-xreset: $(GL_DIR)/lv_fe_top.v
	cd $(GL_DIR) && $(SIM) $(SIM_FLAGS) $(SIM_GL_FLAGS) $(SIM_TB_FLAGS) lv_fe_top.v $(GL_CELLS) \
	    $(MODELS) -I$(SYN_ROOT)/dv/tb $(SYN_ROOT)/dv/gl/lv_xreset_tb.sv $(SIM_TOP) lv_xreset_tb $(SIM_SEED) 1 \
	    > $(GL_DIR)/xreset.log 2>&1; status=$$?; tail -3 $(GL_DIR)/xreset.log; exit $$status

# =============================================================================
# Port budgets of the units
# =============================================================================

BUDGET_DIR    = $(SYN_BUILD)/budgets
BUDGET_FANOUT = 16
BUDGET_CROSS  = 100
SS_LIBS       = $(SYN_LIBS)
FF_LIBS       = $(subst _SS_,_FF_,$(SYN_CELL_LIBS)) $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(LV_MACROS)))
BUDGET_RUN    = LV_PLATFORM=$(SYN_PLATFORM) LV_ROOT=$(SYN_ROOT) LV_FANOUT_LIMIT=$(BUDGET_FANOUT) \
                LV_CROSSING=$(BUDGET_CROSS) \
                LV_NETLIST=$(SYN_BUILD)/lv_fe_top/lv_fe_top.hier.v \
                LV_MACRO_LEFS="$(addprefix $(SYN_PLATFORM)/lef/,$(addsuffix .lef,$(LV_MACROS)))"

.PHONY: budget-late budget-early

# Late times at the slow corner and early times at the fast one, one corner a run, then
# the table. Each run takes about 9 GB.
budgets: budget-late budget-early
	$(PNR_REPORT) budgets $(BUDGET_DIR) $(SYN_ROOT)/syn/budgets.tsv

budget-late:
	mkdir -p $(BUDGET_DIR)
	rm -f $(BUDGET_DIR)/late.txt
	$(BUDGET_RUN) LV_CHECK=max LV_LIBS="$(SS_LIBS)" LV_OUT=$(BUDGET_DIR)/late.txt \
	    openroad -no_init -threads $(NUM_CORES) -exit $(SYN_ROOT)/syn/budgets.tcl > $(BUDGET_DIR)/late.log 2>&1
	grep -q "^budgets: [0-9]* unit pins" $(BUDGET_DIR)/late.log

budget-early:
	mkdir -p $(BUDGET_DIR)
	rm -f $(BUDGET_DIR)/early.txt
	$(BUDGET_RUN) LV_CHECK=min LV_LIBS="$(FF_LIBS)" LV_OUT=$(BUDGET_DIR)/early.txt \
	    openroad -no_init -threads $(NUM_CORES) -exit $(SYN_ROOT)/syn/budgets.tcl > $(BUDGET_DIR)/early.log 2>&1
	grep -q "^budgets: [0-9]* unit pins" $(BUDGET_DIR)/early.log

# =============================================================================
# Timing of the assembled unit layouts
# =============================================================================

BLOCK_DIR      = $(PNR_BUILD)/lv_fe_top
BLOCK_CORNERS  = WC BC
BLOCK_PATHS   ?= 3
BLOCK_CLOCK   ?= balanced
BLOCK_OUT      = $(BLOCK_DIR)/$(BLOCK_CLOCK)
BLOCK_LIBS_WC  = $(SS_LIBS)
BLOCK_LIBS_BC  = $(FF_LIBS)
BLOCK_UNIT_RTL = $(SYN_ROOT)/rtl/$(word 2,$(subst _, ,$(1)))/$(1).v
BLOCK_SOURCES  = $(SYN_ROOT)/rtl/lv_fe_top.v $(foreach unit,$(SYN_UNITS),$(call BLOCK_UNIT_RTL,$(unit)))
BLOCK_RUN      = LV_PLATFORM=$(SYN_PLATFORM) LV_ROOT=$(SYN_ROOT) LV_PNR_BUILD=$(PNR_BUILD) \
                 LV_MACRO_LEFS="$(addprefix $(SYN_PLATFORM)/lef/,$(addsuffix .lef,$(LV_MACROS)))" \
                 LV_UNITS="$(SYN_UNITS)" LV_STUBS=$(BLOCK_DIR)/stubs LV_TOP=$(BLOCK_DIR)/lv_fe_top.v \
                 LV_PATHS=$(BLOCK_PATHS) LV_CLOCK=$(BLOCK_CLOCK) LV_THREADS=$(NUM_CORES) LV_RESET_TREE=1

.PHONY: pnr-block pnr-block-top pnr-block-check $(addprefix pnr-block-,$(BLOCK_CORNERS))

# Both corners one after the other, each run holding the whole block
pnr-block:
	-@$(MAKE) --no-print-directory pnr-block-top
	-@$(foreach corner,$(BLOCK_CORNERS),$(MAKE) --no-print-directory pnr-block-$(corner);)
	$(MAKE) --no-print-directory pnr-block-check

# The top joins the units by name and holds a little logic of its own, so it is built
# with the units as black boxes. Synthesis guesses the times at the boxes, so its slack is
# not checked here, and the assembled timing times that logic between the unit layouts.
# A module of ports alone stands in for a unit that has no layout yet.
pnr-block-top:
	rm -rf $(BLOCK_DIR)/top $(BLOCK_DIR)/stubs $(BLOCK_DIR)/lv_fe_top.v
	mkdir -p $(BLOCK_DIR)/top
	SYN_TOP=lv_fe_top SYN_OUT=$(BLOCK_DIR)/top SYN_SOURCES="$(BLOCK_SOURCES)" SYN_SDC="$(SYN_SDC)" \
	SYN_INCLUDE="$(SYN_INCLUDE)" SYN_LIBS="$(SYN_LIBS)" SYN_LEFS="$(SYN_LEFS)" \
	SYN_DONT_USE="$(SYN_DONT_USE)" SYN_THREADS=$(SYN_THREADS) SYN_EFFORT=$(SYN_EFFORT) \
	SYN_BOXES="$(SYN_UNITS)" LV_ROOT=$(SYN_ROOT) LV_SYNTHESIS=1 \
	    $(SYNTH_SCRIPT) > $(BLOCK_DIR)/top/synth.log 2>&1 \
	    || { tail -40 $(BLOCK_DIR)/top/synth.log; exit 1; }
	mkdir -p $(BLOCK_DIR)/stubs
	for unit in $(SYN_UNITS); do \
	    yosys -q -p "read_verilog -I $(SYN_INCLUDE) -lib $(SYN_ROOT)/rtl/$$(echo $$unit | cut -d_ -f2)/$$unit.v; \
	        write_verilog -noattr -blackboxes $(BLOCK_DIR)/stubs/$$unit.v" > $(BLOCK_DIR)/stubs/$$unit.log 2>&1 \
	        || { cat $(BLOCK_DIR)/stubs/$$unit.log; exit 1; }; \
	done
	$(PNR_REPORT) block-top $(BLOCK_DIR)/top/lv_fe_top.v $(BLOCK_DIR)/lv_fe_top.v \
	    $(foreach unit,$(SYN_UNITS),$(call BLOCK_UNIT_RTL,$(unit)))

$(addprefix pnr-block-,$(BLOCK_CORNERS)): pnr-block-%:
	mkdir -p $(BLOCK_OUT)
	rm -f $(BLOCK_OUT)/$*.rpt $(BLOCK_OUT)/$*.time
	$(BLOCK_RUN) LV_CORNER=$* LV_LIBS="$(BLOCK_LIBS_$*)" LV_OUT=$(BLOCK_OUT)/$*.rpt \
	    /usr/bin/time -f "elapsed %e s, peak memory %M KB" -o $(BLOCK_OUT)/$*.time \
	    $(PNR_RUN_TCL) $(SYN_ROOT)/syn/block_timing.tcl > $(BLOCK_OUT)/$*.log 2>&1 \
	    || { tail -20 $(BLOCK_OUT)/$*.log; exit 1; }

pnr-block-check:
	$(PNR_REPORT) block $(BLOCK_OUT) $(BLOCK_CORNERS) -- $(SYN_UNITS)
