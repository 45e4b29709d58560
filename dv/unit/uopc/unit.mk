# =============================================================================
# unit.mk : lv_uopc unit targets
# =============================================================================

# =============================================================================
# Lint and elaboration
# =============================================================================

UOPC_F        := $(ROOT)/rtl/uopc/lv_uopc.f
UOPC_PD_CHECK := $(ROOT)/rtl/common/lv_pd_check.v
UOPC_PD_PORTS := $(ROOT)/rtl/lint/lv_pd_check_ports.v
UOPC_CHK      := $(ROOT)/dv/checkers/lv_uopc_chk.sv
UOPC_LINT_DIR := $(BUILD)/lint/uopc

# Until the shared predecode check lands, the unit lints against its port list
# and says so on every run
UOPC_LINT_F   := $(UOPC_LINT_DIR)/lv_uopc.f

.PHONY: lint-uopc elab-uopc

$(UOPC_LINT_F): $(UOPC_F)
	@mkdir -p $(@D)
	@if [ -f $(UOPC_PD_CHECK) ]; then \
	    sed 's#^\.\./#$(ROOT)/rtl/#; s#^\([a-z]\)#$(ROOT)/rtl/uopc/\1#' $< > $@; \
	else \
	    echo "lint-uopc: no $(UOPC_PD_CHECK), using the port list $(UOPC_PD_PORTS)"; \
	    sed 's#^\.\./common/lv_pd_check\.v#$(UOPC_PD_PORTS)#; s#^\.\./#$(ROOT)/rtl/#; s#^\([a-z]\)#$(ROOT)/rtl/uopc/\1#' $< > $@; \
	fi

.PHONY: $(UOPC_LINT_F)

lint-uopc: $(UOPC_LINT_F)
	verilator --lint-only -Wall -I$(INC) $(ROOT)/rtl/lint/waivers.vlt -F $(UOPC_LINT_F) \
	    $(MODELS) --top-module lv_uopc
	slang -q -I $(INC) -F $(UOPC_LINT_F) $(MODELS) $(UOPC_CHK) --top lv_uopc
	@echo "lint-uopc: lv_uopc clean"

elab-uopc: $(UOPC_LINT_F)
	$(ELAB) --top lv_uopc $(ELAB_FLAGS) $(addprefix $(ELAB_TRUSTED) ,$(MODELS)) \
	    -I $(INC) -F $(UOPC_LINT_F) > $(UOPC_LINT_DIR)/elab.log 2>&1 \
	    || { cat $(UOPC_LINT_DIR)/elab.log; exit 1; }
	@if grep -q "^Warning" $(UOPC_LINT_DIR)/elab.log; then cat $(UOPC_LINT_DIR)/elab.log; exit 1; fi
	@echo "elab-uopc: lv_uopc clean"
