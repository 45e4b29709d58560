# =============================================================================
# config.mk : open flow settings for the asap7 platform
# =============================================================================

LV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
include $(LV_ROOT)/syn/macros.mk

# Design
export DESIGN_NAME          ?= lv_fe_top
export DESIGN_NICKNAME      ?= $(DESIGN_NAME)
export PLATFORM              = asap7
export VERILOG_FILES         = $(addprefix $(LV_ROOT)/rtl/, \
                                 $(shell grep -v '^//' $(LV_ROOT)/rtl/lv_fe_top.f))
export VERILOG_INCLUDE_DIRS  = $(LV_ROOT)/rtl/include
export SDC_FILE              = $(LV_ROOT)/syn/lv_fe_top.sdc

# Macros
export ADDITIONAL_LEFS       = $(foreach m,$(LV_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS       = $(foreach m,$(LV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO      = 2 2
export GDS_ALLOW_EMPTY       = fake.*

# Corners
export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION     ?= 40
export PLACE_DENSITY        ?= 0.60
