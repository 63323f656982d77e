`verilator_config

// Unit outputs that the present top leaves unread. Synthesis removes their logic.
// Miss handling matches locks by line, so the locked way is not needed.
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'lk_way_valid'*"
// Allocation works from the SQ head and tail pointers.
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'sq_free'*"
