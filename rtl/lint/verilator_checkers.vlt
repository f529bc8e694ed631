// Lint waivers for the bound checkers, read only with the checker list

`verilator_config

// Views of one expected entry or slot record, of which each check compares only some fields
lint_off -rule UNUSEDSIGNAL -file "*/cq_chain_props_checker.sv" -match "*'commit_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*/cq_chain_props_checker.sv" -match "*'record_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*/cq_chain_props_checker.sv" -match "*'record_last_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*/cq_chain_props_checker.sv" -match "*'ff_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*/cq_boundary_props_checker.sv" -match "*'check_round'*"
lint_off -rule UNUSEDSIGNAL -file "*/cq_boundary_props_checker.sv" -match "*'var_round'*"
lint_off -rule UNUSEDSIGNAL -file "*/cq_boundary_props_checker.sv" -match "*'target'*"

// Copies of one processor's write requests, of which only the bank and the block are checked
lint_off -rule UNUSEDSIGNAL -file "*/cq_boundary_props_checker.sv" -match "*'post'*"
lint_off -rule UNUSEDSIGNAL -file "*/cq_boundary_props_checker.sv" -match "*'chan'*"
lint_off -rule UNUSEDSIGNAL -file "*/cq_boundary_props_checker.sv" -match "*'cmsg'*"

// The chain proof reads the retired round's experiment and sequence number by hierarchical name
lint_off -rule UNUSEDSIGNAL -file "*/cq_chain_props_checker.sv" -match "*'owing_experiment_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/cq_chain_props_checker.sv" -match "*'owing_seq_q'*"

// Only the proof's immediate form of a_clear_empties reads this flop, simulation uses |=>
lint_off -rule UNUSEDSIGNAL -file "*/cq_chain_props_checker.sv" -match "*'clear_after_q'*"

// The checkers' assertions disable on the reset that their flops and the RTL take
// asynchronously, and Verilator counts disable iff as a synchronous use. It names the reset
// net by its output alias (m_axi_bready).
lint_off -rule SYNCASYNCNET -file "*/cq_top.sv" -match "*'m_axi_bready'*"
