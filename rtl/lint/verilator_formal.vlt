// Lint waivers for the proof harnesses, read only with FORMAL defined

`verilator_config

// The harnesses leave the outputs of the block open and read the state they check by
// hierarchical name
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/cq_formal_top.svh"
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/cq_formal_ingest.sv"

// The proofs start from the declared value of this flop, which puts reset in the first cycle
lint_off -rule PROCASSINIT -file "*dv/formal/cq_formal_top.svh" -match "*'started_q'*"
lint_off -rule PROCASSINIT -file "*dv/formal/cq_formal_ingest.sv" -match "*'started_q'*"

// The ingest proof drives the unit's reset from a port, and the proof form of its checker
// enables the assertions on the reset that the RTL takes asynchronously
lint_off -rule SYNCASYNCNET -file "*dv/formal/cq_formal_ingest.sv" -match "*'rst_n'*"

// The ingest proof elaborates the ingest alone, so the table package is read but not used
lint_off -rule UNUSEDPARAM -file "*/cq_cfg_slot_pkg.sv" -match "*'STALL_W'*"

// The proof form of the ingest checker leaves out the rule that the stream master holds its
// beat, which the proof does not assume, so it reads none of the master's ports
lint_off -rule UNUSEDSIGNAL -file "*/cq_ingest_checker.sv" -match "*'s_axis_tdata'*"
lint_off -rule UNUSEDSIGNAL -file "*/cq_ingest_checker.sv" -match "*'s_axis_tvalid'*"
lint_off -rule UNUSEDSIGNAL -file "*/cq_ingest_checker.sv" -match "*'s_axis_tlast'*"

// a_soft_read_layer runs in simulation only, so the proof form of the boundary checker does
// not read its term
lint_off -rule UNUSEDSIGNAL -file "*/cq_boundary_props_checker.sv" -match "*'soft_read_layer'*"

// The safety task assumes no processor latency, so it does not read the latency bounds
lint_off -rule UNUSEDPARAM -file "*dv/formal/cq_formal_chain.sv" -match "*'ISSUE_MAX'*"
lint_off -rule UNUSEDPARAM -file "*dv/formal/cq_formal_chain.sv" -match "*'DRAIN_MAX'*"

// The flush_local task builds the flush terms but proves only the lemmas l_*
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_chain.sv" -match "*'flush_slot_timed'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_chain.sv" -match "*'flush_last_timed'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_chain.sv" -match "*'flush_age_timed'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_chain.sv" -match "*'flush_work'*"

// The owed results are a ring of 8 entries with counts modulo 16, so the top bit of an
// index selects no entry
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_chain.sv" -match "*'index'*"

// Views of one descriptor, owed result, queue entry, tag, layer or bank, of which each
// invariant compares only some fields
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_chain.sv" -match "*'head_desc'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_chain.sv" -match "*'descriptor'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_chain.sv" -match "*'owed'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_chain.sv" -match "*'newest'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_chain.sv" -match "*'queued'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_proc.sv" -match "*'bank'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_proc.sv" -match "*'check_bank'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_proc.sv" -match "*'layer'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_proc.sv" -match "*'queued'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_proc.sv" -match "*'side_word'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_proc.sv" -match "*'r1_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_proc.sv" -match "*'r2_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_proc.sv" -match "*'r3_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_proc.sv" -match "*'launch'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_proc.sv" -match "*'finish'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/cq_formal_proc.sv" -match "*'entry'*"

// The table check's column bound is always met where the column blocks fill their field, as
// in the reduced build, and the assumption is kept for other sizes
lint_off -rule CMPCONST -file "*dv/formal/cq_formal_proc.sv" -lines 74

// The processor proofs assume no soft clear, so the stream model's clear outputs stay open
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/cq_formal_proc.sv" -match "*'stream_cleared_q'*"
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/cq_formal_proc.sv" -match "*'clear_active_q'*"
