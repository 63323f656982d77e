`verilator_config

// Unit outputs that the present top leaves unread. Synthesis removes their logic.
// The load pipes need only hit and data from the L1D; way and state serve the checker and miss handling.
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'dcr_state'*"
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'dcr_way'*"
// Miss handling matches locks by line, so the locked way is not needed.
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'lk_way_valid'*"
// Allocation works from the SQ head and tail pointers.
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'sq_free'*"
