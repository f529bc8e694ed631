# Collioure-QLDPC

Collioure-QLDPC is a streaming sliding-window decoder for spatially coupled CSS
quantum LDPC codes, written in SystemVerilog for one 480 MHz clock in ASAP7. It
accepts one syndrome round of up to 80 X and 80 Z detectors per microsecond over
AXI4-Stream, keeps a window of twelve rounds, and runs one layered, normalized
min-sum iteration with 5-bit messages on four pipelined window processors each
time a round enters. The oldest round leaves the window as hard decisions, and
the decoder reports the logical-observable flips of every round within thirteen
rounds of its arrival.

## Block diagram

```
                 APB4                          AXI4-Stream syndromes
                  |                                      |
           +------v------+     +-------------+    +------v------+
           |   cq_regs   |---->|cq_cfg_tables|    |  cq_ingest  |
           +------+------+     +------+------+    +------+------+
                  |                   |                  |
                  |            +------v------+    +------v------+
                  |            |  cq_prior   |    |cq_chain_seq |
                  |            +------+------+    +------+------+
                  |                   |                  |
                  |            +------v------------------v------+
                  |            |            cq_store            |
                  |            +---+--------+--------+--------+-+
                  |                |        |        |        |
                  |             +--v--+  +--v--+  +--v--+  +--v--+
                  |             |proc |  |proc |  |proc |  |proc |
                  |             |  0  |  |  1  |  |  2  |  |  3  |
                  |             +-----+  +-----+  +-----+  +--+--+
                  |              cq_window_proc, four instances |
                  |                                     +-------v-----+
                  |                                     |  cq_commit  |
                  |                                     +-------+-----+
                  |                                     +-------v-----+
                  +<------------------------------------+cq_obs_frame +--> feed-forward
                  |                                     +-------+-----+
                  |                                     +-------v-------+
                  +<------------------------------------+ cq_result_dma +--> AXI4 records
                  |                                     +---------------+
                 irq
```

## Features

- One syndrome round per microsecond per side, X and Z time-multiplexed on the
  same processors.
- Coupling memory up to 2 through the blocks H0, H1 and H2, loaded at
  configuration from circulant shifts of size 16.
- Compressed check messages (two minima, an index and the signs) and a
  per-variable memory term on the posterior.
- Active and shadow configuration banks that swap only at an experiment boundary.
- Detection of sequence gaps, short and long rounds and early first rounds, with an
  error record and a clean chain after each.
- Back-to-back experiments, and a flush every 320 cycles when the input is idle
  after a final round, which stops once the window is empty.
- Observable flips on a valid/ready feed-forward port, tagged with the
  experiment number.
- Round, fault, end and error records written by an AXI4 master into a host ring, in
  bursts of up to four records that never cross a 4 KiB boundary or the ring end, with at
  most four bursts in flight, a full test on an issue pointer, and write errors that drop
  records without stopping the decoder.
- A soft clear that empties the chain, finishes the bursts already issued and keeps the
  tables and registers.
- APB4 registers, interrupts, error status and counters. The register header for
  software is `sw/cq_regs.h`.

## Building and testing

The test command, which CI runs, is:

```
make lint test elab coverage formal mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped and reduced builds, and Verible on `rtl/` |
| `make test` | every test of `dv/tests.list` in the simulator, with assertions on |
| `make test TESTS=a,b` | the named tests only |
| `make elab` | the synthesis lint of the shipped and reduced builds, which refuses latches, combinational loops and undriven or multiply driven nets |
| `make sim-verilator TEST=name` | one test built and run under Verilator |
| `make synth` | synthesis at the ASAP7 slow corner, with the report in `build/synth/summary.rpt` |
| `make pnr` | synthesis, then layout with the stock OpenROAD flow in `build/pnr/`, with both the slow and the fast corner |
| `make synth SYNTH_BUILD=reduced` | the same for the reduced build, and likewise for `make pnr` |
| `make test-long` | the 20,000-round continuous test of `dv/tests_long.list` |
| `make accuracy` | use case 3: fixed-point against floating-point NumPy models on 2,000 experiments |
| `make coverage` | every test of `dv/tests.list` under Verilator with line, branch and cover-point coverage, checked against 90 % of lines and branches and the test plan's cover points, with the figures in `build/coverage/summary.txt` |
| `make mutants` | every mutant of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `make mutants-ci` | the mutants of the units that have their own testbench (store, window processor and result DMA) |
| `make formal` | the chain proofs on the reduced build, with one line per assertion in `build/formal/summary.txt` (see `doc/formal.rst`) |
| `make tool-versions` | the versions of the tools in use |

The shipped build is far past 40,000 cells, so the layout is run on the reduced
build (`make pnr SYNTH_BUILD=reduced`), from the same constraints and settings
(`syn/cq_top.sdc` and `syn/config.mk`).

All output goes to `build/`. Tests run in parallel, each in its own folder under
`build/test/`, and the run ends with a line such as `test: 12 passed, 0 failed`.
To add a test, append a line to `dv/tests.list` with its name, file list, top
module, seed and plusargs. The RTL file lists are `rtl/cq_rtl.f` (shipped
build), `rtl/cq_rtl_reduced.f` (two processors, a span of two rounds and
circulants of 4) and `rtl/cq_checkers.f` (bound checkers, simulation only).
Lint waivers are in `rtl/lint/`, each with its reason.

`.ci/run` installs what is missing, sets up Python with galois, NumPy and SciPy
in `build/venv`, and runs the test command on a fresh clone. Testbench waivers for the
Verilator builds of `make coverage` and `make sim-verilator` are in `dv/tb/cq_tb.vlt`.

The tools, their versions and the step that each one runs are listed in
`tools/README.rst`.

## Measured results

Each figure was measured on the shipped build unless a reduced build is named, by the
make target in the last column. Targets are those of the requirements.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Processor slot time, largest reference code | at most 320 cycles | 306 cycles worst (counter register) | `make test-long` (`top_continuous_long`) |
| Processor slot time, largest code with shared columns read first | at most 320 cycles | 306 cycles | `make test` (`top_shared_columns`) |
| Processor slot time, 20 random legal codes at the largest limits, half of them with shuffled rows | at most 320 cycles | 306 to 316 cycles | `make test` (`top_random_01` to `top_random_20`) |
| Round acceptance, 20,000 rounds | within 480 cycles | 7 cycles worst, mean 3 | `make test-long` |
| Observable latency after the last beat, 20,000 rounds | at most 12 x 480 + 320 = 6,080 cycles | 5,771 cycles worst, mean 5,464 | `make test-long` |
| Records of 20,000 rounds through the ring | every record bit-exact, none lost | 80,861 records in 21,309 bursts (476 split at 4 KiB), all read back and matched, none dropped | `make test-long` |
| Final round with idle input, entry to the end record's write response, answers within 24 cycles, half-rate `awready` and `wready` | at most 12 x 320 = 3,840 cycles | 3,770 cycles worst | `make test` (`top_ring_flush_latency`) |
| Same, answers delayed up to 150 cycles | at most 3,840 cycles | 3,863 to 3,886 cycles in three of five experiments (missed, listed as a known issue) | `make test TESTS=top_ring_flush_latency_slow_bus` |
| Boundary cost, first round arriving during a flush slot, last beat to its shift | the rest of that slot, at most one slot time (4 + 304 cycles) | 223 cycles worst over 8 arrival points | `make test` (`top_boundary_costs`) |
| Boundary cost, first round at the nominal rate after a final round | at most one slot time (4 + 304 cycles) | 49 cycles | `make test` (`top_boundary_costs`) |
| Boundary cost, first round after the flush has stopped | 0 beyond the path of any round (4 cycles from the last beat to the shift) | 4 cycles, 0 extra | `make test` (`top_boundary_costs`) |
| Boundary cost, back-to-back experiments with no idle input | 0 | entry gap 301 cycles at the boundary, 304 at most inside the experiments | `make test` (`top_boundary_costs`) |
| Fixed-point against floating-point failure rate, 2,000 experiments of 16 rounds at p = 0.003 | at most 1.25 | 1.031 (3.35 % against 3.25 %) | `make accuracy` |
| Same, memory term off (`largest_nomem`) | at most 1.25 | 1.43 (missed, listed as a known issue) | `python3 dv/scripts/cq_accuracy.py --code dv/tests/cases/largest_nomem.json` |
| Message, posterior and prior storage | at most 131,072 bits | 130,636 bits (arrays 125,312 from the synthesis summary, pipeline registers and tables counted from the RTL) | `make synth` and the storage table in `doc/decoder.rst` |
| Cell area | reported | 110,371 µm² (751,245 cells, no macros) | `make synth` |
| Macro area | reported | 0 (every array is flops) | `make synth` |
| Setup slack at the slow corner, ideal clock, 2,083 ps | no negative slack | −21.7 ps before repair (missed, listed as a known issue); the synthesis estimate of the layout meets the clock with 8 ps to spare | `make synth` |
| Reduced build layout: routed, router DRC, setup and hold slack at the slow and fast corners | all routed, no DRC, no negative slack | 0 DRC, 0 antenna violations, setup +460.3 ps, hold +8.4 ps (66,844 standard cells); the flow gives no count of unrouted nets, so "all routed" is not checked | `make pnr SYNTH_BUILD=reduced` |
| Reduced build chain proofs: commit order, nothing lost or repeated, abort clearing, experiment isolation, flush commit within 4 x 320 = 1,280 cycles of a final round's entry | proven | 36 assertions proven unbounded by k-induction (13 properties and 23 invariants) in about 60 s | `make formal` |
| Line coverage of `rtl/*.sv`, bound checkers apart, one exclusion (`dv/coverage/exclusions.tsv`) | at least 90 % | 99.9 % (2,076 of 2,079 coverage points) | `make coverage` |
| Branch coverage, same files | at least 90 % | 99.2 % (973 of 981 branches) | `make coverage` |
| Test plan cover points | every one hit | 20 of 20 hit | `make coverage` |
| Mutants of `dv/mutants/mutants.tsv` (30 rows) | every one killed or proved equivalent, at most two waived | 26 killed, 2 proved equivalent (M21, M30), 2 waived (M26, M27) | `make mutants` |
| CI run (`.ci/run`, 8 cores) | well inside 120 minutes | 15 minutes | `.ci/run` |

The latency and acceptance figures were taken with random feed-forward backpressure up to
50 %, arrival jitter around the nominal round period and, in `make test-long`, `awready`,
`wready` and the host's reads at half rate with write responses delayed up to 300 cycles.

The ten worst setup endpoints of the shipped build at the slow corner with an ideal clock,
from `build/synth/timing.rpt` of `make synth`:

| Endpoint | Slack |
| --- | --- |
| `g_proc[3].u_window_proc.u_check.acc_q[40]` | −21.7 ps |
| `g_proc[3].u_window_proc.u_check.acc_q[408]` | −21.6 ps |
| `g_proc[2].u_window_proc.u_check.acc_q[17]` | −16.5 ps |
| `g_proc[2].u_window_proc.u_check.acc_q[385]` | −16.5 ps |
| `g_proc[2].u_window_proc.u_check.acc_q[16]` | −14.8 ps |
| `g_proc[2].u_window_proc.u_check.acc_q[384]` | −14.8 ps |
| `g_proc[2].u_window_proc.u_check.acc_q[154]` | −12.4 ps |
| `g_proc[2].u_window_proc.u_check.acc_q[522]` | −12.4 ps |
| `g_proc[3].u_window_proc.u_issue.choice_after_q[21]` | −10.6 ps |
| `g_proc[2].u_window_proc.u_check.acc_q[130]` | −9.8 ps |

Line and branch coverage per unit, from `build/coverage/summary.txt` of `make coverage`:

| Unit (file) | Lines | Branches |
| --- | --- | --- |
| `cq_cfg_tables.sv` | 100.0 % (247 of 247) | 100.0 % (85 of 85) |
| `cq_chain_seq.sv` | 100.0 % (133 of 133) | 98.3 % (58 of 59) |
| `cq_commit.sv` | 100.0 % (166 of 166) | 100.0 % (86 of 86) |
| `cq_commit_walk.sv` | 100.0 % (89 of 89) | 100.0 % (44 of 44) |
| `cq_fifo.sv` | 100.0 % (17 of 17) | 100.0 % (29 of 29) |
| `cq_ingest.sv` | 100.0 % (114 of 114) | 98.0 % (49 of 50) |
| `cq_obs_flips.sv` | 100.0 % (45 of 45) | 100.0 % (14 of 14) |
| `cq_obs_frame.sv` | 100.0 % (132 of 132) | 100.0 % (44 of 44) |
| `cq_proc_check.sv` | 100.0 % (42 of 42) | 100.0 % (24 of 24) |
| `cq_proc_issue.sv` | 100.0 % (121 of 121) | 100.0 % (30 of 30) |
| `cq_proc_read.sv` | 100.0 % (146 of 146) | 100.0 % (44 of 44) |
| `cq_proc_walk.sv` | 100.0 % (101 of 101) | 100.0 % (115 of 115) |
| `cq_proc_writeback.sv` | 100.0 % (89 of 89) | 100.0 % (33 of 33) |
| `cq_ram_1r1w.sv` | 100.0 % (4 of 4) | 100.0 % (6 of 6) |
| `cq_ram_1r2w.sv` | 100.0 % (5 of 5) | 100.0 % (9 of 9) |
| `cq_regs.sv` | 98.9 % (186 of 188) | 94.4 % (68 of 72) |
| `cq_reset_sync.sv` | 100.0 % (5 of 5) | 100.0 % (2 of 2) |
| `cq_result_dma.sv` | 100.0 % (168 of 168) | 100.0 % (82 of 82) |
| `cq_seq_phase.sv` | 100.0 % (78 of 78) | 100.0 % (29 of 29) |
| `cq_store.sv` | 100.0 % (31 of 31) | 100.0 % (9 of 9) |
| `cq_store_bank.sv` | 100.0 % (36 of 36) | 100.0 % (5 of 5) |
| `cq_store_scoreboard.sv` | 100.0 % (7 of 7) | 100.0 % (6 of 6) |
| `cq_store_state.sv` | 100.0 % (41 of 41) | 100.0 % (22 of 22) |
| `cq_store_syndrome.sv` | 100.0 % (23 of 23) | 100.0 % (18 of 18) |
| `cq_window_proc.sv` | 98.0 % (50 of 51) | 96.9 % (62 of 64) |
| **total** | 99.9 % (2076 of 2079) | 99.2 % (973 of 981) |

## Known issues

Tests that fail for a known reason are listed in `dv/known_issues.list`, one a line with
the reason. Other known issues:

- The shipped build misses the setup target at the slow corner with an ideal clock
  (−21.7 ps before repair, on the check-node accumulators of the window processors). An
  earlier version of the design showed −57.6 ps, the first two attempts gave −106.7 and
  −113.5 ps, and with the result DMA and the soft clear added the worst path, from one
  processor's issue through a shared bank into another processor's read stage, reached
  −210.2 ps. A third attempt addressed each bank's read port from the processor that claims
  it at the phase start and formed the write-back message ahead of the accumulator select,
  which gave −21.7 ps. The synthesis tool's estimate after repair meets the clock with 8 ps
  to spare, but no layout of the full design has been run, because the shipped build is far
  past 40,000 cells. The next step would split the second read stage ahead of the
  accumulators, which needs more storage than the 131,072-bit limit leaves (a first try
  took the total to 131,724 bits).
- Equivalence of the routed netlist with the RTL, and a gate-level run from unknown
  values, have not been run.
- With write responses slower than about 130 cycles, the end record of a final round with
  idle input misses the 3,840-cycle budget of use case 2 (`top_ring_flush_latency_slow_bus`).
  The final round commits about 3,700 cycles after it enters, so the budget leaves the bus
  about 130 cycles, as `doc/interface.rst` (Write bursts) states.
- With the memory term off, the largest reference code misses the accuracy limit (ratio
  1.43). Its weight-2 columns meet a single check in the final round, and a check message
  is limited to 11 after normalization, so the variable cannot flip without the memory
  term. The code set has no construction at the largest limits with every column of
  weight 3 or more.
- The slot bound of 320 cycles is measured on the reference codes and 20 random codes at
  the largest limits, not proven for every table that the table check accepts. The issue
  follows the table's entry order, so a shuffled row costs a few cycles (316 against 309
  for the same code in sorted order).
- The table's write-back position field is still checked by the table check, but the
  processors choose their own write-back order, so it has no effect.
- The chain proofs cut the processors and the store, so the processors' own use of the
  window flags and the contents of the captured banks are not proven. The proofs assume no
  soft clear and no reset after the first cycle, and the flush bound assumes processor
  latencies of at most 32 cycles to `issued` and 16 to `drained` (`doc/formal.rst`). The
  flush bound ends at the commit, not at the end record.
- The soft clear's bound of 496 cycles from request to flush is derived in
  `doc/microarchitecture.rst` and asserted in every top-level test, but not proven, and
  only the tests that request a clear exercise it.
- The reference model has no timing. It cannot tell whether a soft clear met a swap before
  or after the swap took effect, so `top_clear_swap` reads the outcome from the registers
  and sets the model to match. A swap request that meets a first round at the head of the
  round queue is tested only with the round held there by `CTRL.enable`
  (`top_swap_at_head`), not with one held by feed-forward backpressure or a running slot.
- The top-level testbench reads a few internal nets (the record port, the shift, the soft
  clear levels and the ring tail), so renaming them breaks its build.
- Mutants M26 and M27 (store padding entries past the window) are waived with their
  reasons in `dv/mutants/mutants.tsv`, so no further waiver is left. The cover point
  `cov_shared_column_stall` is hit by every top-level test and so says little about the
  shared-column case. `dv/coverage/notes.rst` lists the code that no test reaches and the
  stimulus that would reach it.
- On the reduced build the store unit test and most top-level tests run (`top_reduced_*`,
  with the code `dv/tests/cases/reduced.apb`). The stimulus-file tests, the saturation,
  backlog and enable tests and the comparison with the NumPy model run on the shipped
  build only, and the reduced tests apply the shipped build's latency limit.
- A write response with no burst in flight is ignored, `bid` is not checked, and EXOKAY
  counts as an error.
- `make test-long` (20,000 rounds, about 6.5 minutes alone on this machine) is not part of
  CI.
