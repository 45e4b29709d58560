// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// The shared include files define every constant of the block, and each
// module uses only some of them.
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'LV_*"

// Concurrent assertions sample the asynchronous reset in disable iff.
lint_off -rule SYNCASYNCNET -file "*/dv/checkers/*"

// Inputs for the predication units, which are not in this build yet.
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_ret_role'*"

// Control fields, the learner offer and the throttle verdicts feed lv_conv
// and lv_pred, which are not in this build yet.
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_ctl_pred_en'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_ctl_body_max'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_ctl_learn_win'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_crit_cand_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_thr_allow'*"
// Inputs for the critical-branch table, the predication units and the
// control registers, which are not in this build yet.
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_res_oldq'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_csr_req_*'*"

// The learner's results and the descriptor read go to the critical and
// predication tables, which are not in this build yet.
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_conv_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_pred_rd_entry_de'*"

// Decode events for the performance counters of the control registers,
// which are not in this build yet.
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_evt_*'*"
