# =============================================================================
# tools.mk : team tool commands behind the generic make variables
# =============================================================================

# Simulation
SIM             ?= poppy sim
SIM_FLAGS       ?= --threads 1 --build-threads 1
SIM_SEED         = --seed
SIM_TOP          = --top
SIM_TB_FLAGS    ?= --timescale 1ns/1ps --stop-after-errors 1
SIM_DPI_LIB     ?= -sv_lib
SIM_RANDOM_INIT ?= --two-state=random:7 --two-state-module lv_fe_top
SIM_PARAM       ?= -G

# Synthesis front end used as the elaboration check
ELAB         ?= gatesyn lint
ELAB_FLAGS   ?= --rules chip --no-latches
SYNTH        ?= gatesyn
ELAB_TRUSTED ?= --ours

# Synthesis script, settings passed in SYN_* environment variables
SYNTH_TOOLS  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYNTH_SCRIPT ?= $(SYNTH) $(SYNTH_TOOLS)/synth.tcl

# Layout, run by the open flow's make files
PNR_EXE      ?= /usr/local/bin/laypnr

# A Tcl script of OpenROAD commands in the router, without its start-up file
PNR_RUN_TCL  ?= $(PNR_EXE) -no_init -exit

# Equivalence of a routed unit netlist with its RTL
EQ_SCRIPT    ?= $(SYNTH_TOOLS)/eq.sh

# Gate-level simulation of a netlist with the kit's cell models
SIM_GL_FLAGS ?= -nospecify

# Router settings passed to the flow. Port delays are budgets against neighbours whose
# clock trees match this unit's, so the virtual clock follows the tree. The stock flow
# scripts do not read PNR_ALIGN_VIRTUAL_CLOCKS, so the command runs from a hook at the
# start of every step that loads the design. The hook first copies the constraints into
# the mode of every corner, because the router keeps one latency for a virtual clock
# in each mode and the flow reads the constraints into the first mode only.
PNR_ALIGN_HOOK  = $(SYNTH_TOOLS)/align_clocks.tcl
PNR_HOOK_STEPS  = SYNTH FLOORPLAN MACRO_PLACE TAPCELL PDN GLOBAL_PLACE_SKIP_IO IO_PLACEMENT \
                  GLOBAL_PLACE RESIZE DETAIL_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE FILLCELL \
                  FINAL_REPORT
PNR_TOOL_VARS  ?= $(foreach step,$(PNR_HOOK_STEPS),PRE_$(step)_TCL=$(PNR_ALIGN_HOOK))

# The final report stops the alignment and sets the latency of each corner from its
# tree itself, so that its check does not rest on the alignment.
PNR_TOOL_VARS  += LV_PORT_CLOCK_HOLD_TCL=$(SYNTH_TOOLS)/stop_align.tcl
