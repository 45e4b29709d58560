# =============================================================================
# tlm.mk : transaction-level model build and self-test
# =============================================================================

# TLM_BIND selects the predictor binding: bim for the bimodal-only predictor,
# obs once the loop predictor and the observation point of lv_bpd are built.
# TLM_UNITS lists the other units whose observation modules are bound, by
# default every unit whose RTL is present. lv_crit waits for lv_pred, because
# its resolution PC and branch kind are tied off until lv_pred drives them.
TLM_DIR   := $(ROOT)/dv/tlm
TLM_RTL   := $(or $(RTL_ROOT),$(ROOT)/rtl)
tlm_built  = $(wildcard $(TLM_RTL)/$(1)/lv_$(1).v)
TLM_BIND  ?= $(if $(wildcard $(TLM_RTL)/bpd/lv_bpd_loop.v),obs,bim)
TLM_UNITS ?= $(foreach unit,thr conv pred,$(if $(call tlm_built,$(unit)),$(unit))) \
             $(if $(and $(call tlm_built,crit),$(call tlm_built,pred)),crit)
TLM_SV    := $(TLM_DIR)/lv_tlm_mon.sv $(TLM_DIR)/lv_tlm_bind_$(TLM_BIND).sv \
             $(foreach unit,$(TLM_UNITS),$(TLM_DIR)/lv_tlm_$(unit).sv)
TLM_CPP   := $(filter-out %/tlm_selftest.cpp %/tlm_dpi.cpp,$(sort $(wildcard $(TLM_DIR)/*.cpp)))
TLM_H     := $(wildcard $(TLM_DIR)/*.h)

TB_SV            += $(TLM_SV)
HARNESS_CPP      += $(TLM_CPP) $(TLM_DIR)/tlm_dpi.cpp
HARNESS_H        += $(TLM_H)

# =============================================================================
# Self-test on directed streams
# =============================================================================

TLM_SELFTEST := $(BUILD)/tlm/tlm_selftest
UNIT_TESTS   += tlm_selftest

.PHONY: tlm-selftest

$(TLM_SELFTEST): $(call cxx_objects,$(TLM_CPP) $(TLM_DIR)/tlm_selftest.cpp)
	@mkdir -p $(dir $@)
	$(CXX) -o $@ $^

$(TEST_OUT)/tlm_selftest/result: $(TLM_SELFTEST)
	@mkdir -p $(@D)
	@$(TLM_SELFTEST) > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh tlm_selftest $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status

tlm-selftest: $(TEST_OUT)/tlm_selftest/result
