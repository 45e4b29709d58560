// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// The shared include files define every constant of the block, and each
// module uses only some of them.
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'LV_*"

// Concurrent assertions sample the asynchronous reset in disable iff.
lint_off -rule SYNCASYNCNET -file "*/dv/checkers/*"

// Inputs for the critical-branch table, the predication units and the
// control registers, which are not in this build yet.
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_rgn_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_res_oldq'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_csr_req_*'*"

// Outputs of lv_pred and of the aligner for the critical table, the throttle
// and region marking in de, which are not in this build yet.
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_pred_new_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_pred_inv_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_pred_rd_*_de'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_res_pc'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_res_cond'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_res_guard'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fe_top.v" -match "*Signal is not used: 'lv_ib_rgn_*'*"
