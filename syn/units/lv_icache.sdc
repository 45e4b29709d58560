# =============================================================================
# lv_icache.sdc : f1 port budgets of the instruction cache
# =============================================================================

# The ITLB answer and the aligner's capture of the block must together leave the cache 1.3 ns
# of the cycle, as the instruction cache document states. The ITLB answers from a register and
# the aligner registers the block, so both sides are given less than the default 40%.
set tlb_input_max  500
set f1_output_max  700

set_input_delay  -clock clk_io -max $tlb_input_max [get_ports lv_tlb_resp_*]
set_output_delay -clock clk_io -max $f1_output_max [get_ports {lv_ic_valid_f1 lv_ic_pc_f1* lv_ic_idx_f1* lv_ic_data_f1* lv_ic_flt_f1* lv_ic_flt_hw_f1*}]
