// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// The shared include files define every constant of the block, and each
// module uses only some of them.
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'LV_*"

// Concurrent assertions sample the asynchronous reset in disable iff.
lint_off -rule SYNCASYNCNET -file "*/dv/checkers/*"
