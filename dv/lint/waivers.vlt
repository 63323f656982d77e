`verilator_config

// Unit outputs that the present top leaves unread. Synthesis removes their logic.
// The store-address check sends one event per part, and every reader compares each part alone.
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'chk_last'*"
// The load pipes need only hit and data from the L1D; way and state serve the checker and miss handling.
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'dcr_state'*"
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'dcr_way'*"
// The predictor keeps store-set IDs in its own tables; the SQ does not store them.
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'mdp_sq_id'*"
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'mdp_ssid'*"
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'mdp_ssid_valid'*"
// The LQ trains the predictor itself, and the pipes find split accesses from the address.
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'rd_pch'*"
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'rp_pch'*"
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'rd_split'*"
lint_off -rule UNUSEDSIGNAL -file "*lvl_top.v" -match "*'rp_split'*"
