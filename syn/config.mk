# =============================================================================
# config.mk : open flow settings for the layout of one unit
# =============================================================================

LV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
include $(LV_ROOT)/syn/macros.mk

# Design
UNIT                        ?= lv_itlb
PNR_BUILD                   ?= $(LV_ROOT)/build/pnr
export DESIGN_NAME           = $(UNIT)
export DESIGN_NICKNAME       = $(UNIT)
export PLATFORM              = asap7
export SYNTH_NETLIST_FILES   = $(PNR_BUILD)/$(UNIT)/syn/$(UNIT).v
export VERILOG_FILES         = $(SYNTH_NETLIST_FILES)
export SDC_FILE              = $(LV_ROOT)/syn/unit.sdc

# Settings of one unit, where it has its own
-include $(LV_ROOT)/syn/units/$(UNIT).mk

# Macros
export ADDITIONAL_LEFS       = $(foreach m,$(LV_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS       = $(foreach m,$(LV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO     ?= 2 2
export GDS_ALLOW_EMPTY       = fake.*

# Corners
export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Timing scenes
# Every corner is timed in a mode of its own, so that the port clock can take the
# latency of that corner's tree. The platform sets PLATFORM_TCL after this file, so the
# value is forced, and syn/scenes.tcl sources the platform's script first.
override export PLATFORM_TCL = $(LV_ROOT)/syn/scenes.tcl
export LV_SCENE_SDC_TCL      = $(LV_ROOT)/syn/scene_sdc.tcl
LV_TIMED_STEPS               = FLOORPLAN GLOBAL_PLACE RESIZE DETAIL_PLACE CTS GLOBAL_ROUTE \
                               DETAIL_ROUTE
$(foreach step,$(LV_TIMED_STEPS),$(eval export POST_$(step)_TCL = $(LV_ROOT)/syn/port_clock.tcl))

# Floorplan
export CORE_UTILIZATION     ?= 45
export PLACE_DENSITY        ?= 0.60

# Pins
# The units have up to several thousand port bits, so pins may sit on every track of two
# layer pairs. Otherwise the narrow units would need a die sized by their pins.
export IO_PLACER_H           = M4 M6
export IO_PLACER_V           = M5 M7
export PLACE_PINS_ARGS       = -min_distance 1 -min_distance_in_tracks

# Timing repair
export HOLD_SLACK_MARGIN    ?= 10
export SETUP_SLACK_MARGIN   ?= 0

# Reports
export POST_FINAL_REPORT_TCL = $(LV_ROOT)/syn/corners.tcl
