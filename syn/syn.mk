# =============================================================================
# syn.mk : synthesis of the block and of single units
# =============================================================================

SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
ifndef SYNTH_SCRIPT
include $(SYN_ROOT)/tools/tools.mk
endif
include $(SYN_ROOT)/syn/macros.mk

SYN_BUILD    ?= $(SYN_ROOT)/build/syn
SYN_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR   = $(SYN_PLATFORM)/lib/NLDM
SYN_THREADS  ?= $(shell nproc)
SYN_EFFORT   ?= high

# Slow corner, RVT cells, the platform's own cell bars
SYN_CELL_LIBS = $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
                  AO_RVT_SS_nldm_211120.lib.gz \
                  INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz \
                  SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_LIBS      = $(SYN_CELL_LIBS) $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(LV_MACROS)))
SYN_LEFS      = $(SYN_PLATFORM)/lef/asap7_tech_1x_201209.lef \
                $(SYN_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                $(addprefix $(SYN_PLATFORM)/lef/,$(addsuffix .lef,$(LV_MACROS)))
SYN_DONT_USE  = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Units of the block, kept in place by the block run so that their port times can be read
SYN_UNITS     = lv_ftq lv_bpd lv_btb lv_icache lv_itlb lv_align lv_pred lv_dec lv_ren \
                lv_conv lv_crit lv_thr lv_csr_evt lv_csr

SYN_SDC       = $(SYN_ROOT)/syn/lv_fe_top.sdc
SYN_INCLUDE   = $(SYN_ROOT)/rtl/include

# Unit sources, from the folder named by the unit prefix
UNIT         ?= lv_btb
UNIT_DIRS    ?= $(word 2,$(subst _, ,$(UNIT)))
UNIT_SOURCES  = $(wildcard $(SYN_ROOT)/rtl/common/*.v) \
                $(foreach d,$(UNIT_DIRS),$(wildcard $(SYN_ROOT)/rtl/$(d)/*.v))
UNIT_SDC      = $(SYN_ROOT)/syn/unit.sdc

define syn_run
	@test -d $(SYN_PLATFORM) || { echo "synth: no asap7 platform in $(SYN_PLATFORM)"; exit 1; }
	mkdir -p $(6)
	rm -f $(6)/summary.txt
	SYN_TOP=$(1) SYN_OUT=$(6) SYN_SOURCES="$(2)" SYN_SDC="$(3)" \
	SYN_INCLUDE="$(SYN_INCLUDE)" SYN_LIBS="$(SYN_LIBS)" SYN_LEFS="$(SYN_LEFS)" \
	SYN_DONT_USE="$(SYN_DONT_USE)" SYN_THREADS=$(SYN_THREADS) SYN_EFFORT=$(SYN_EFFORT) \
	SYN_KEEP="$(4)" SYN_STAGES="$(5)" LV_ROOT=$(SYN_ROOT) LV_SYNTHESIS=1 \
	    $(SYNTH_SCRIPT) > $(6)/synth.log 2>&1 \
	    || { tail -40 $(6)/synth.log; exit 1; }
	@cat $(6)/summary.txt
	@awk '/worst setup slack/ { exit ($$4 < 0) }' $(6)/summary.txt
endef

.PHONY: synth synth-unit

synth:
	$(call syn_run,lv_fe_top,$(SYN_ROOT)/rtl/lv_fe_top.f,$(SYN_SDC),$(SYN_UNITS),,$(SYN_BUILD)/lv_fe_top)

synth-unit:
	$(call syn_run,$(UNIT),$(UNIT_SOURCES),$(UNIT_SDC),,,$(SYN_BUILD)/$(UNIT))
