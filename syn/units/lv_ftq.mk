# =============================================================================
# lv_ftq.mk : timing repair settings of the FTQ layout
# =============================================================================

# The block-port inputs reach lv_bpd_upd_valid, lv_pf_valid and lv_flush_all
# through a few gates that also carry the hold buffers of their minimum
# delays. Repair keeps 5 ps of setup slack in reserve: with none, the hold
# buffers it adds after setup repair leave these outputs short at WC, and
# with 10 or more it cannot add the hold buffers that BC needs.
export SETUP_SLACK_MARGIN    = 5
