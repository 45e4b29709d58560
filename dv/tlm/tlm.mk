# =============================================================================
# tlm.mk : transaction-level model build and self-test
# =============================================================================

# TLM_BIND selects the predictor binding: bim for the bimodal-only predictor,
# obs once the observation point of lv_bpd is in the build. TLM_UNITS lists
# the other units whose observation modules are bound (crit thr).
TLM_DIR   := $(ROOT)/dv/tlm
TLM_BIND  ?= bim
TLM_UNITS ?=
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

$(TLM_SELFTEST): $(TLM_CPP) $(TLM_DIR)/tlm_selftest.cpp $(TLM_H)
	@mkdir -p $(dir $@)
	$(CXX) -std=c++17 -O2 -g -Wall -I$(TLM_DIR) -o $@ $(TLM_CPP) $(TLM_DIR)/tlm_selftest.cpp

$(TEST_OUT)/tlm_selftest/result: $(TLM_SELFTEST)
	@mkdir -p $(@D)
	@$(TLM_SELFTEST) > $(@D)/sim.log 2>&1; \
	sh $(ROOT)/dv/tb/result.sh tlm_selftest $(@D)/sim.log $$? > $@; \
	status=$$?; cat $@; exit $$status

tlm-selftest: $(TEST_OUT)/tlm_selftest/result
