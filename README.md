# Collioure-QLDPC

Collioure-QLDPC is a streaming sliding-window decoder for spatially coupled CSS
quantum LDPC codes, written in SystemVerilog for one 480 MHz clock in ASAP7. It
accepts one syndrome round of up to 80 X and 80 Z detectors per microsecond over
AXI4-Stream, keeps a window of twelve rounds, and runs one layered, normalized
min-sum iteration with 5-bit messages on four pipelined window processors each
time a round enters. The oldest round leaves the window as hard decisions, and
the decoder reports the logical-observable flips of every round within thirteen
rounds of its arrival.
A round can also be soft: it then carries a 3-bit reliability bin for every
measurement, and each measurement-fault variable of that round starts from the prior
of its bin. A code may have coupling memory 3, so that a fault flips detectors up to
three rounds after it, as circuit-level noise models give.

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

## Release

This release decodes the largest configuration of the requirements at 480 MHz in ASAP7 with
every feature below built. It meets the clock after synthesis at the slow corner, and the
reduced build and one full-size window processor are laid out, routed and proven equal to
their RTL. The shipped build is laid out whole with every net routed, no DRC violation and setup and
hold met at both corners, and its routed netlist is proven equal to the RTL unit by unit,
the top module included. Its measured results and known issues follow the build instructions. The block
has no known data corruption or hang. Use case 2 is met only with the bus response time that
the Interface document (Write bursts) states, and the accuracy limit of use case 3 is missed with
the memory term off.

Soft readout is the first feature added after the release, and coupling memory 3 the second.
A table with no H3 entry decodes bit for bit as in release 1.0 with the same slot times, and
every release target still holds with memory-3 tables, soft rounds in the stream and swaps
between the two kinds of table (results below). Hard rounds keep their format
and their results bit for bit, and every release target still holds with soft rounds in the
stream (results below).

## Features

- One syndrome round per microsecond per side, X and Z time-multiplexed on the
  same processors.
- Coupling memory up to 3 through the blocks H0 to H3, loaded at configuration from
  circulant shifts of size 16. The table check marks a table with an H3 entry as a memory-3
  table (`STATUS` bits 5 and 6), whose captures of the retiring round follow the phase B
  drains of the two oldest processors. Each side has one fold-owed bit that holds a layer's
  finish, not its reads, until the retiring round's folds have landed. `FEATURES` (0x054)
  tells software that soft rounds and coupling memory 3 are supported.
- Compressed check messages (two minima, an index and the signs) and a
  per-variable memory term on the posterior.
- Active and shadow configuration banks that swap only at an experiment boundary, with a
  table check that refuses a bank whose slot-time bound exceeds the 320-cycle flush
  interval.
- Soft rounds: bit 18 of the first beat marks a round of 13 beats whose ten extra beats
  carry a 3-bit reliability bin per measurement variable. The measurement-fault variables
  of a soft round take their prior from a soft prior table of eight 6-bit entries per side,
  which swaps with the configuration bank, and take no memory refresh. Hard and soft
  rounds mix freely, also within one experiment.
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
make lint test elab coverage formal mutants test-long
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped and reduced builds, first on the RTL alone and then with the bound checkers of `rtl/cq_checkers.f`, then on every proof harness with `FORMAL` defined (`make lint-formal`), Verible on `rtl/`, and a C99 syntax check of `sw/cq_regs.h` |
| `make test` | every test of `dv/tests.list` in the simulator, with assertions on |
| `make test TESTS=a,b` | the named tests only |
| `make elab` | the synthesis lint of the shipped and reduced builds, which refuses latches, combinational loops and undriven or multiply driven nets |
| `make sim-verilator TEST=name` | one test built and run under Verilator |
| `make synth` | synthesis of the shipped build at the ASAP7 slow corner, with the report in `build/synth/summary.rpt` (`SYNTH_BUILD=reduced` for the reduced build) |
| `make pnr` | synthesis and layout of the reduced build and of one full-size window processor with the stock OpenROAD flow, at the slow and the fast corner, in `build/pnr/reduced/` and `build/pnr/proc/`, then `make equiv` and `make gate` (`PNR_DESIGN=reduced` or `proc` for one design, `PNR_DESIGN=full` for the shipped build in `build/pnr/full/`) |
| `make equiv` | each routed netlist of `make pnr` against its RTL in the equivalence checker |
| `make gate` | `top_reduced_smoke_ports` on the synthesized netlist of the reduced build, with every flop starting unknown |
| `make test-long` | the 20,000-round continuous tests of `dv/tests_long.list`: hard rounds, soft rounds, and a memory-3 code with a quarter of its rounds soft |
| `make accuracy` | use case 3 on 2,000 experiments: fixed-point against floating-point NumPy models with hard rounds, with soft rounds and on the memory-3 code under its circuit-level fault model, and soft against hard decoding |
| `make coverage` | the tests of `dv/coverage/coverage.list` under Verilator with line, branch and cover-point coverage, checked against 90 % of lines and branches and the test plan's cover points, with the figures in `build/coverage/summary.txt` (`COVERAGE_LIST=dv/tests.list` runs every test) |
| `make mutants` | every mutant of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `make mutants-ci` | the mutants of the units that have their own testbench (store, window processor and result DMA) |
| `make formal` | the chain, soft clear, ingest, processor read and scoreboard proofs and the bounded write check on the reduced build, with one line per assertion in `build/formal/summary.txt` (see `doc/formal.rst`) |
| `make tool-versions` | the versions of the tools in use |

The shipped build is far past 40,000 cells, so `make pnr` lays out the reduced build
(`cq_top` of `rtl/cq_rtl_reduced.f`) and one window processor at full size
(`cq_window_proc` of `rtl/cq_rtl.f`, which holds the worst paths), both from
`syn/config.mk` and `syn/cq_top.sdc`. The port delays count from the clock at one register
of the block, at each corner, because a placed block has its neighbours on the same balanced
tree (Interface, Port timing). The processor alone is timed against these port budgets, not
against the store and its neighbours. The shipped build is synthesized and timed whole by
`make synth`, and you can lay it out whole with `make pnr PNR_DESIGN=full`, from the same
configuration and constraints. That run keeps the units of `PNR_UNITS_full` in the Makefile
apart in synthesis and layout, so that its routed netlist can be proved unit by unit. On four
cores and the memory-3 RTL, with other jobs keeping the machine's load near 20,
`make pnr PNR_DESIGN=full` took 70 to 92 minutes up to its report check with a peak of
13.0 GB of memory, and needs about 16 GB free and 30 GB of disk (`tools/README.rst`). The
latest run, with the proof of its routed netlist, took 84 minutes in all with
`BUILD_JOBS=4`. The default `make pnr`,
with both proofs and the gate-level test, took 11 to 20 minutes with `BUILD_JOBS=2` under
loads of 15 to 21, and no step took more than 1.6 GB. `make pnr` runs outside CI.

All output goes to `build/`. Tests run in parallel, each in its own folder under
`build/test/`, and the run ends with a line such as `test: 12 passed, 0 failed`.
To add a test, append a line to `dv/tests.list` with its name, its file lists joined by
commas (an RTL list, `rtl/cq_checkers.f` where the bound checkers are wanted, and a
testbench list), its top module, seed and plusargs. The RTL file lists are
`rtl/cq_rtl.f` (shipped build) and `rtl/cq_rtl_reduced.f` (two processors, a span of two
rounds and circulants of 4), and `rtl/cq_checkers.f` holds the bound checkers, simulation
only. `dv/tb/cq_tb.f` is the top-level testbench, and `dv/tb/cq_tb_ports.f` the same
testbench in its port-level mode, which reads nothing inside the block and so also runs on a
netlist. Lint waivers are in `rtl/lint/`, each with its reason: `verilator.vlt` for the RTL, `verilator_checkers.vlt` for the run with the checkers, so that a signal that only a checker reads cannot hide an unused RTL signal, and `verilator_formal.vlt` for the runs on the proof harnesses, which also read the checkers' proof-only branches compiled with `FORMAL`.

`.ci/run` installs what is missing, sets up Python with galois, NumPy and SciPy
in `build/venv`, and runs the test command on a fresh clone. Testbench waivers for the
Verilator builds of `make coverage` and `make sim-verilator` are in `dv/tb/cq_tb.vlt`.

The tools, their versions, their run times and the step that each one runs are listed in
`tools/README.rst`.

## Measured results

Each figure was measured on the shipped build unless a reduced build or the processor is
named, by the make target in the last column. Targets are those of the requirements.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Processor slot time, largest reference code | at most 320 cycles | 306 cycles worst (counter register) | `make test-long` (`top_continuous_long`) |
| Processor slot time, largest code with shared columns read first | at most 320 cycles | 306 cycles | `make test` (`top_shared_columns`) |
| Processor slot time, 20 random legal codes at the largest limits, half of them with shuffled rows | at most 320 cycles | 306 to 319 cycles | `make test` (`top_random_01` to `top_random_20`) |
| Back-to-back experiments across 8 swaps between random legal codes of 1 to 5 block rows and rows of 1 to 10 entries | bit-exact, every swap applied | every output matched in all three tests, largest slot time 185 to 263 cycles | `make test` (`top_mixed_swaps_a`, `top_mixed_swaps_b`, `top_mixed_swaps_backlog`) |
| Processor slot time, slowest table found that the table check accepts | at most 320 cycles | 320 cycles, equal to its slot-time bound | `make test` (`top_slot_accepted`) |
| Tables whose slot-time bound exceeds 320 cycles | refused | bounds of 321, 326 and 336 cycles refused, `ERR_STATUS.table refused` set and the active table kept | `make test` (`top_slot_refused`, `top_slot_review_shared`, `top_slot_worst`) |
| Round acceptance, 20,000 rounds | within 480 cycles | 7 cycles worst, mean 3 | `make test-long` |
| Soft rounds, 20,000 rounds with readout bins: slot time, acceptance, latency after the last beat, ring records | at most 320, within 480 and at most 6,080 cycles; every record bit-exact | slot 306, acceptance 24 and latency 5,729 cycles worst; 80,856 records written, read back and matched, none dropped | `make test-long` (`top_soft_continuous_long`) |
| Soft rounds, largest code, both sides, feed-forward and result-bus backpressure up to 50 % | the same | slot 306, acceptance 22 and latency 5,717 cycles worst | `make test` (`top_soft_continuous`) |
| Soft and mixed rounds against the NumPy model's expected files (every round soft, hard and soft mixed within and across experiments, a code with nonzero measurement shifts) | bit-exact | every commit matched | `make test` (`top_stim_soft`, `top_stim_mixed`, `top_stim_meas_shift`) |
| Observable latency after the last beat, 20,000 rounds | at most 12 x 480 + 320 = 6,080 cycles | 5,725 cycles worst, mean 5,418 (44 cycles earlier than release 1.0, because the commit walk takes a block row a cycle) | `make test-long` |
| Records of 20,000 rounds through the ring | every record bit-exact, none lost | 80,861 records in 21,309 bursts (476 split at 4 KiB), all read back and matched, none dropped | `make test-long` |
| Final round with idle input, entry to the end record's write response, answers within 24 cycles, half-rate `awready` and `wready` | at most 12 x 320 = 3,840 cycles | 3,729 cycles worst | `make test` (`top_ring_flush_latency`) |
| Same, answers delayed up to 150 cycles | at most 3,840 cycles | 3,836 cycles worst, met by 4 cycles (missed by up to 51 cycles before the commit walk took a block row a cycle) | `make test` (`top_ring_flush_latency_slow_bus`) |
| Boundary cost, first round arriving during a flush slot, last beat to its shift | the rest of that slot, at most one slot time (4 + 304 cycles) | 220 cycles worst over 8 arrival points | `make test` (`top_boundary_costs`) |
| Boundary cost, first round at the nominal rate after a final round | at most one slot time (4 + 304 cycles) | 53 cycles | `make test` (`top_boundary_costs`) |
| Boundary cost, first round after the flush has stopped | 0 beyond the path of any round (4 cycles from the last beat to the shift) | 4 cycles, 0 extra | `make test` (`top_boundary_costs`) |
| Boundary cost, back-to-back experiments with no idle input | 0 | entry gap 301 cycles at the boundary, 304 at most inside the experiments | `make test` (`top_boundary_costs`) |
| Fixed-point against floating-point failure rate, 2,000 experiments of 16 rounds at p = 0.003 | at most 1.25 | 1.031 (3.35 % against 3.25 %) | `make accuracy` |
| Soft rounds, fixed-point against floating-point failure rate, 2,000 experiments of 16 soft rounds at p = 0.008, where the floating-point soft model fails 3.35 % | at most 1.25 | 1.224 (4.10 % against 3.35 %); met by a small margin, the two 95 % intervals overlap widely | `make accuracy` |
| Soft rounds against hard rounds, fixed point, the same 2,000 experiments decoded both ways at p = 0.003, the rate of use case 3 | soft lower | 0.70 % soft against 3.60 % hard | `make accuracy` |
| Same, memory term off (`largest_nomem`) | at most 1.25 | 1.43 (missed, listed as a known issue) | `python3 dv/scripts/cq_accuracy.py --code dv/tests/cases/largest_nomem.json` |
| Memory-3 codes (`largest_m3` at the largest limits with nonzero H2 and H3, `row_h3`, `h3_meas`, 20 random codes, `reduced_m3`): hard and soft rounds mixed, back to back, aborts, swaps with memory-2 tables, a reset or the soft clear's `CTRL` write at every cycle 0 to 60 after a late-captured shift (the write also 61 to 100 on the shipped build), where the clear starts 4 cycles after its write, clears that start at +0 to +5 and before the shift, clears while the commit unit offers an abort marker that is not taken, also while a burst owes data beats or answers, and slots ended on the issue barrier with a final round alone at the oldest position | bit-exact with the reference model | every output matched in the 68 `top_m3_*` tests of `dv/tests.list` (205 tests in all passed in the last CI run) | `make test` (`top_m3_*`) |
| Memory-3 stimulus files against the NumPy model's expected files (hard, soft mixed, all-zero, soft rounds on H3-only measurement blocks) | bit-exact | every commit matched | `make test` (`top_m3_stim_largest`) and `model_selftest` |
| Processor slot time, largest memory-3 code (`largest_m3`) | at most 320 cycles | 306 cycles worst; the table check bounds it at 309 | `make test-long` (`top_m3_continuous_long`) |
| Processor slot time, 20 random memory-3 codes at the largest limits, half with shuffled rows, rounds at the nominal rate only | at most 320 cycles | 303 to 308 cycles in reference order and 306 to 312 with shuffled rows; bounds 308 to 318 | `make test` (`top_m3_random_01` to `top_m3_random_20`) |
| Processor slot time, half of the rounds as a backlog, so that the barrier wait, fold hold and capture hold occur: `random_m3_03`, `random_m3_07` and the reduced build's `reduced_m3` | at most 320 cycles and the table check's bound | 313 cycles against a bound of 318, 312 against 312, and 58 against 70 | `make test` (`top_m3_review_slot_random_03`, `top_m3_review_slot_random_07`, `top_m3_reduced_review_slot_bound`) |
| Memory-3 tables at the slot-time bound | accepted at most 320, refused above | a table bounded at 320 accepted and measuring 316 cycles, one bounded at 321 refused with `ERR_STATUS.table refused` | `make test` (`top_slot_m3_accepted`, `top_slot_m3_refused`) |
| Memory-3 code, 20,000 rounds, a quarter of them soft with readout bins: acceptance, latency after the last beat, ring records | within 480 and at most 6,080 cycles; every record bit-exact | acceptance 22 and latency 5,761 cycles worst; 80,833 records written, read back and matched, none dropped | `make test-long` (`top_m3_continuous_long`) |
| Memory-3 final round with idle input, entry to the end record's write response | at most 3,840 cycles | 3,688 cycles worst | `make test` (`top_m3_flush_latency`) |
| Memory-3 boundary costs: first round in a flush slot, back to back with no idle input | the rest of the slot; 0 | 199 cycles worst over the flush slots (bound 307); 0 extra cycles | `make test` (`top_m3_boundary_costs`) |
| Memory-2 slot times with the memory-3 RTL | unchanged | 306 (`top_continuous`, `top_shared_columns`), 319 (`top_random_19`) and 320 (`top_slot_accepted`) cycles, as in release 1.0 | `make test` |
| Fixed-point against floating-point failure rate, memory-3 code under its circuit-level fault model, 2,000 experiments of 16 rounds at p = 0.005, where the floating-point model fails 2.75 % | at most 1.25 | 1.164 (3.20 % against 2.75 %); the two 95 % intervals overlap widely | `make accuracy` |
| Message, posterior and prior storage (the store's arrays, edge buffers, check-node accumulators and tables, the soft prior tables and the processors' scaled normalization tables included) | at most 131,072 bits | 128,996 bits; the processors' pipeline registers count as logic | `make synth` (arrays and soft prior tables, 125,504 bits) and the storage table in `doc/decoder.rst` |
| Reliability bins, input data listed apart from the storage | listed apart | assembly register 480 bits, bin queue 7,680 bits in 11 macros of 1,472 bits (16,192 bits of capacity), bin buffer of four positions 1,920 bits | `make synth` |
| Cell area | reported | 118,422.2 µm² (807,279 cells in the layout estimate, 174,850 of them registers) | `make synth` |
| Macro area | reported | 906.5 µm², the 11 `fakeregfile_32x46` register files of the bin queue; every other array is flops | `make synth` |
| Setup slack at the slow corner, ideal clock, 2,083 ps with 50 ps uncertainty | no negative slack | +66.5 ps, worst at the found-layer register of processor 1's walk; the synthesis estimate of the layout meets the clock with 19 ps to spare. The register-file macro has a typical-corner Liberty only, so its paths are timed at typical | `make synth` |
| Reduced build layout (`cq_top` of `rtl/cq_rtl_reduced.f`), memory-3 RTL as it stands, port delays from the clock at a register: routed, router DRC, setup and hold slack at the slow (WC) and fast (BC) corners, 2,083 ps | every net routed, no DRC violation, no negative slack | met: 0 of 77,422 signal nets unrouted, 0 opens, 0 DRC and 0 antenna violations; setup +426.8 ps (WC) and +682.2 ps (BC), hold +33.0 ps (WC) and +7.3 ps (BC); routed clock latency 189.2 to 212.9 ps (WC) and 108.9 to 129.5 ps (BC); 14,111 hold buffers, of which the clock tree step inserted 12,977 for 10,966 endpoints and stopped at its buffer limit (15,355 in an earlier run with the port delays on the clock pin); 58,909 cells after synthesis, 78,997 standard cells placed on 23,462 µm²; port delay check in two later runs on the same RTL: 135 inputs and 227 outputs checked, every timed one 50 ps (minimum) and 625 ps (maximum) from `u_reset_sync.sync_q[0]` at both corners, 38 inputs without a timed path and 46 constant outputs | `make pnr` |
| Full-size window processor layout (`cq_window_proc` of `rtl/cq_rtl.f`, processor 0 with the soft prior path), same RTL and checks | every net routed, no DRC violation, no negative slack | met: 0 of 47,353 signal nets unrouted, 0 opens, 0 DRC and 0 antenna violations; setup +307.3 ps (WC) and +875.1 ps (BC), hold +35.5 ps (WC) and +8.6 ps (BC); routed clock latency 138.7 to 166.2 ps (WC) and 85.7 to 104.5 ps (BC); 4,564 hold buffers (8,006 in an earlier run with the port delays on the clock pin); 35,186 cells after synthesis, 45,975 standard cells placed on 12,100 µm²; port delay check in two later runs: 2,231 inputs and 659 outputs checked, every timed one 50 ps and 625 ps from `drain_count_q[0]` at both corners, 382 inputs without a timed path | `make pnr` |
| Shipped build layout (`cq_top` of `rtl/cq_rtl.f` with the units of `PNR_UNITS_full` kept), RTL of release 1.0, same checks | every net routed, no DRC violation, no negative slack | missed: 0 of 1,038,702 signal nets unrouted, 0 opens, 0 DRC and 0 antenna violations; setup -67.1 ps (WC, total -1,154.8 ps) and +687.6 ps (BC), hold +16.4 ps (WC) and -7.6 ps (BC, total -535.4 ps); 772,344 cells after synthesis, 1,057,174 standard cells placed on a die of 532.5 µm by 532.5 µm (48.1 % of the core), first attempt | `make pnr PNR_DESIGN=full` |
| Shipped build layout with the soft-readout units and the bin queue macros, clock tree of strong buffers | as above | missed on hold: 0 of 1,053,460 signal nets unrouted, 0 opens, 0 DRC and 0 antenna violations; setup +13.6 ps (WC) and +519.2 ps (BC), hold +58.3 ps (WC) and -4.7 ps (BC, total -34.3 ps); 771,303 cells after synthesis with 11 `fakeregfile_32x46` macros, 1,073,300 standard cells placed on a die of 289,521 µm² (49.0 % of the core); 45 min 41 s in all and 12.5 GB peak memory with `BUILD_JOBS=4` | `make pnr PNR_DESIGN=full` |
| Shipped build layout, memory-3 RTL, port delays on a virtual clock whose latency followed the clock tree, default clock buffers, first attempt | as above | missed on hold: 0 of 1,108,662 signal nets unrouted, 0 opens, 0 DRC and 0 antenna violations; setup +7.5 ps (WC) and +231.9 ps (BC), hold -54.7 ps (WC) and -218.8 ps (BC, total -410.8 ps); clock tree 662.7 to 690.0 ps at WC; 179,865 hold buffers; 811,364 cells after synthesis, 1,129,663 standard cells placed on a die of 301,191 µm²; 92 minutes and 12.9 GB peak memory with `BUILD_JOBS=4` | `make pnr PNR_DESIGN=full` |
| Shipped build layout, memory-3 RTL, port delays from the clock at a register, second attempt | as above | met: 0 of 1,084,269 signal nets unrouted, 0 opens, 0 DRC and 0 antenna violations; setup +119.4 ps (WC) and +666.8 ps (BC), hold +34.6 ps (WC) and +3.0 ps (BC); clock tree 626.8 to 651.9 ps at WC; 168,676 hold buffers, 167,700 of them from the clock tree step for 155,239 endpoints; 811,871 cells after synthesis, 1,105,339 standard cells placed on a die of 301,358 µm² (49.0 % of the core); the GDS merge stopped when the machine's disk filled, so it was run again alone (the flow's `do-gds-merged`), its merged GDS was copied to `6_final.gds` as the flow does, and the report check was run on its own | `make pnr PNR_DESIGN=full` and `tools/check_pnr.sh` |
| Shipped build layout, memory-3 RTL as it stands, port delays from the clock at a register, both hooks, in one run | every net routed, no DRC violation, no negative slack | met: 0 of 1,084,269 signal nets unrouted, 0 opens, 0 DRC and 0 antenna violations; setup +119.4 ps (WC) and +666.8 ps (BC), hold +34.6 ps (WC) and +3.0 ps (BC); routed clock latency 540.5 to 685.1 ps (WC) and 316.8 to 424.0 ps (BC); 168,676 hold buffers (22 in the floorplan, 167,700 in the clock tree step for 155,239 endpoints, 954 in global routing); 811,871 cells after synthesis, 1,105,339 standard cells placed on a die of 301,358 µm² (49.0 % of the core); port delay check: 135 inputs and 275 outputs checked, every timed one 50 ps and 625 ps from `u_reset_sync.sync_q[0]` at both corners, 7 inputs without a timed path and 29 constant outputs (4 min 44 s, 8.5 GB); 84 minutes in all with the proof below and 13.0 GB peak memory with `BUILD_JOBS=4` | `make pnr PNR_DESIGN=full`, and `tools/check_pnr.sh` again for the port delay check, which the run's own copy of the scripts did not yet hold |
| Shipped build's routed netlist against its RTL, unit by unit, first attempt | proven equal | not proven: 30 of 38 modules proven in 362 s (the store and its 24 banks, one processor, the commit, observable, prior and result DMA units); the top module, three processors, the tables, the sequencer, the ingest and the registers refused (exit status 3) because the routed netlist leaves some unit outputs or inputs undriven | `tools/equiv_units.py`, as `make equiv PNR_DESIGN=full` runs it, on the RTL of that attempt |
| Shipped build's routed netlist against its RTL, unit by unit, with the soft-readout units | proven equal | not proven: 37 of 38 modules proven in 662 s (the four processors, the store and its 24 banks, and every other unit); the top module refused (exit status 3) because 19 of the 40 bits of the prior unit's input `proc_prior_var_req` read nets that nothing in `cq_top` drives | `make equiv PNR_DESIGN=full` |
| Shipped build's routed netlist against its RTL, unit by unit, memory-3 RTL, second layout | proven equal | proven: 38 of 38 modules, the top module among them, in 725 s of the equivalence checker (12 minutes 37 seconds, 1.6 GB peak). The layout's final report reconnected 105 unit inputs that nothing inside their unit reads and left 24 without a driver, because its netlist step still recorded one driver an input. The same hook, with the record of the current netlist step taken through buffers, was run again alone on the layout's `6_final.odb`, reconnected those 24 and wrote the netlist that was proved. No cell or wire changed | `make equiv PNR_DESIGN=full` with `PNR_NETLIST` set to that netlist |
| Shipped build's routed netlist against its RTL, unit by unit, the one-run layout above | proven equal | proven: 38 of 38 modules, the top module among them, in 628 s of the equivalence checker (656 s for the step). The layout's final report reconnected 129 unit inputs that nothing inside their unit reads and left none without a driver | `make pnr PNR_DESIGN=full` (`make equiv`) |
| Routed netlists of the two layouts above against their RTL | proven equal | both proven (exit status 0), the reduced build in 63 to 158 s with the control rule off and the processor in 36 to 95 s, in two runs under different loads | `make pnr` (`make equiv`) |
| Synthesized netlist of the reduced build layout above in one top-level test, started from unknown flops | passes, every control output known after reset | passed, unchanged: `top_reduced_smoke_ports` ran 40 rounds with 42 records and 40 feed-forward transfers matched, and the reset checker saw all eight control outputs known | `make pnr` (`make gate`) |
| Chain proofs on the reduced build with the active table free to be memory-2 or memory-3: commit order, nothing lost or repeated, abort clearing, experiment isolation, flush commit within 4 x 320 = 1,280 cycles of a final round's entry, soft clear within 101 cycles of its request with the window and queues empty after it, captures after the drains of every processor that writes the side, the fold hold on every live target while its side owes a fold, a set fold-owed bit clearing within the walk's bound, the retired banks refused until their captures | proven | 48 assertions proven unbounded by k-induction (tasks `safety`, `flush_local`, `flush` and `clear`), and 24 on the ingest alone with its soft path, among them tready low in a clear and only with room, room in the staging, no push into a full round queue, a head held valid and unchanged until popped or cleared, which is the chain tasks' head assumption and no detection events in a marker (task `ingest`) | `make formal` |
| Processor proofs on the reduced build, same tables: reads only of live rounds of one experiment, no read past a pending write, no layer finishing while its check round is held for a fold, writes after their reads, processor 0 reading its own round's bins | proven | 21 assertions proven unbounded by k-induction (tasks `reads` and `scoreboard`, which both hold `a_soft_bins_own` and `h_bins_formed`), and 4 more bounded at 20 cycles (task `writes`, which also holds those two), among them no write-back after a capture and no write into the retired Z bank before its capture | `make formal` |
| Line coverage of `rtl/*.sv`, bound checkers apart, one exclusion (`dv/coverage/exclusions.tsv`) | at least 90 % | 99.8 % (2,975 of 2,982 coverage points) | `make coverage` |
| Branch coverage, same files | at least 90 % | 99.3 % (1,509 of 1,519 branches) | `make coverage` |
| Test plan cover points, the 16 of soft rounds and the 6 of coupling memory 3 included | every one hit | 42 of 42 hit | `make coverage` |
| Mutants of `dv/mutants/mutants.tsv` (50 rows, 25 of them in control logic: 27 in M01 to M44 from the first draw of 30 and its replacements, 5 in M46 to M51 drawn on the soft-readout logic, 15 in M54 to M69 drawn on the memory-3 logic and on the lines that the round queue's pointer control and the registered-read wrapper rewrote, M64 and M71 written by hand, and M70 drawn while M69 was out of the table) | every one killed or proved equivalent, at most two waived | 44 killed, 4 proved equivalent (M21, M30, M59, M61), 2 waived (M26, M27); M05, M08, M09, M45, M48, M52 and M53 left the table when their lines went, and replacements were drawn in their place. M69 followed its line into `cq_pkg.sv` and is killed by `top_continuous` through the commit, chain property and boundary property checkers, in a run of that row alone on the RTL with the slot arithmetic in the package. M70 is killed by `top_continuous` through the commit and chain property checkers. M71 is killed by `top_m3_reduced_review_oldest_markers` through the boundary property checker in 4 s, in a run of that row alone | `make mutants`, and `make mutants-ci MUTANT_UNITS=M69` (and `M71`) for M69 and M71 |
| CI run (`.ci/run`, 8 cores) | about half an hour | missed: 54.9 minutes (3,292 s) on a fresh clone with an empty HOME and no other large job on the machine, exit status 0; 205 tests passed, `make coverage` took 1,733 s, `make mutants` 324 s (50 rows), `make formal` 200 s for its longest task and the three long tests up to 341 s. An earlier run with a layout of the shipped build sharing the machine took 85.5 minutes | `.ci/run` |

The latency and acceptance figures were taken with random feed-forward backpressure up to
50 %, arrival jitter around the nominal round period and, in `make test-long`, `awready`,
`wready` and the host's reads at half rate with write responses delayed up to 300 cycles.

The worst setup endpoints of the shipped build at the slow corner with an ideal clock, from
`build/synth/timing.rpt` of `make synth`, are the found-layer register of a processor's walk
(`u_walk.found_q`, +66.5 ps from the walk's queue count), two bits of the result DMA's next
record address (+81.8 and +97.7 ps), the sequencer's record credit from the round queue's
read pointer (+103.8 ps) and a processor's issue choice (+107.2 ps). The memory-3 slot-time
terms of the table check, which first missed the clock by 11.9 ns, are pipelined in a module
of their own (`cq_cfg_slot_memory3.sv`) and are no longer among the ten. The timing report
lists only these ten endpoints.

Line and branch coverage per unit, from `build/coverage/summary.txt` of `make coverage`:

| Unit (file) | Lines | Branches |
| --- | --- | --- |
| `cq_bin_buffer.sv` | 100.0 % (31 of 31) | 100.0 % (19 of 19) |
| `cq_cfg_slot_check.sv` | 100.0 % (284 of 284) | 100.0 % (88 of 88) |
| `cq_cfg_slot_memory3.sv` | 98.9 % (360 of 364) | 98.4 % (127 of 129) |
| `cq_cfg_tables.sv` | 100.0 % (258 of 258) | 100.0 % (95 of 95) |
| `cq_chain_seq.sv` | 100.0 % (137 of 137) | 98.3 % (58 of 59) |
| `cq_commit.sv` | 100.0 % (163 of 163) | 100.0 % (84 of 84) |
| `cq_commit_walk.sv` | 100.0 % (101 of 101) | 100.0 % (43 of 43) |
| `cq_fifo_ctrl.sv` | 100.0 % (17 of 17) | 100.0 % (29 of 29) |
| `cq_ingest.sv` | 100.0 % (138 of 138) | 98.4 % (61 of 62) |
| `cq_obs_flips.sv` | 100.0 % (45 of 45) | 100.0 % (14 of 14) |
| `cq_obs_frame.sv` | 100.0 % (132 of 132) | 100.0 % (44 of 44) |
| `cq_proc_check.sv` | 100.0 % (57 of 57) | 100.0 % (27 of 27) |
| `cq_proc_issue.sv` | 100.0 % (136 of 136) | 100.0 % (36 of 36) |
| `cq_proc_read.sv` | 100.0 % (218 of 218) | 100.0 % (261 of 261) |
| `cq_proc_walk.sv` | 100.0 % (140 of 140) | 100.0 % (158 of 158) |
| `cq_proc_writeback.sv` | 100.0 % (105 of 105) | 100.0 % (37 of 37) |
| `cq_ram_1r1w.sv` | 100.0 % (4 of 4) | 100.0 % (6 of 6) |
| `cq_ram_1r1w_reg.sv` | 100.0 % (3 of 3) | 100.0 % (2 of 2) |
| `cq_ram_1r2w.sv` | 100.0 % (5 of 5) | 100.0 % (9 of 9) |
| `cq_regs.sv` | 99.0 % (189 of 191) | 94.6 % (70 of 74) |
| `cq_reset_sync.sv` | 100.0 % (5 of 5) | 100.0 % (2 of 2) |
| `cq_result_dma.sv` | 100.0 % (167 of 167) | 100.0 % (81 of 81) |
| `cq_seq_phase.sv` | 100.0 % (82 of 82) | 100.0 % (33 of 33) |
| `cq_store.sv` | 100.0 % (31 of 31) | 100.0 % (9 of 9) |
| `cq_store_bank.sv` | 100.0 % (36 of 36) | 100.0 % (5 of 5) |
| `cq_store_scoreboard.sv` | 100.0 % (7 of 7) | 100.0 % (6 of 6) |
| `cq_store_state.sv` | 100.0 % (43 of 43) | 100.0 % (22 of 22) |
| `cq_store_syndrome.sv` | 100.0 % (31 of 31) | 100.0 % (21 of 21) |
| `cq_window_proc.sv` | 98.0 % (50 of 51) | 96.9 % (62 of 64) |
| **total** | 99.8 % (2,975 of 2,982) | 99.3 % (1,509 of 1,519) |

## Known issues

Tests that fail for a known reason are listed in `dv/known_issues.list`, one a line with
the reason. Other known issues:

- With write responses slower than about 170 cycles, the end record of a final round with
  idle input misses the 3,840-cycle budget of use case 2. Its burst address is issued about
  3,670 cycles after the final round enters, so the budget leaves the bus about 170 cycles,
  as the Interface document (Write bursts) states. `top_ring_flush_latency_slow_bus`, with
  answers delayed up to 150 cycles, now meets it by 4 cycles.
- With the memory term off, the largest reference code misses the accuracy limit (ratio
  1.43). Its weight-2 columns meet a single check in the final round, and a check message
  is limited to 11 after normalization, so the variable cannot flip without the memory
  term. The code set has no construction at the largest limits with every column of
  weight 3 or more.
- Most hold buffers of the layouts sit between registers, not at the ports. The clock
  uncertainty of 50 ps applies to hold as well as setup, and after placement, with ideal
  clocks, 4,586 register endpoints of the reduced build miss hold at the fast corner with it
  and none with 10 ps. The second and the one-run layout of the shipped build on the memory-3 RTL
  (`make pnr PNR_DESIGN=full`) meet every check of the layout with 168,676 hold buffers,
  but with 3.0 ps of hold slack at the fast corner, and the reduced build and the processor
  keep under 10 ps there too. In the first attempt, with the ports on a virtual clock, the
  worst hold path between registers ran from `u_chain_seq` into the syndrome register of
  `u_store` and missed by 6.4 ps at the fast corner, as on the soft-readout RTL (4.7 ps).
- The layout check (`make pnr`) finds no delay on a constant output, because such an output
  has neither an arrival nor a timing check in the router's timer, so a constant output that
  lost its minimum or maximum delay still passes. The reduced build has 46 constant outputs
  (`m_axi_awaddr[4:0]`, `m_axi_awburst`, `m_axi_awcache`, `m_axi_awid`, `m_axi_awprot`,
  `m_axi_awsize`, `m_axi_wdata[63:52]`, `m_axi_wdata[15:11]` and `m_axi_wstrb`), and the
  processor has none. An input that drives nothing (38 in the reduced build, 382 in the
  processor) is tested through its arrival alone, so a delay counted from another register
  with the same clock arrival also passes. Deliberate test bugs on a copy of the constraints
  showed both (`tools/README.rst`, Port delay check). The check prints the delays that it
  reads, 50 ps and 625 ps on every other input and output of both layouts, but does not
  compare them with the budgets of the Interface document (Port timing).
- The shipped build's routed netlist is proven unit by unit, and its top module only with the
  hook that puts unit inputs that nothing inside their unit reads back on their drivers'
  nets before the netlist is written (`tools/README.rst`). The router leaves such inputs on
  nets without a driver when it buffers the net or takes out a synthesis buffer, and it
  names none of them, so the proof depends on the hook's own record. In the one-run layout
  the hook reconnected 129 of them and left none, and the top module was proved.
- The equivalence proof of the reduced build runs with the checker's control rule off,
  because the reset synchronizer's register finds no partner in the reference, so glitches
  on the clock and the clears are left to timing (`tools/README.rst`). The gate-level test
  runs on the synthesized netlist of the reduced build, not on a routed one.
- The slot-time bound of the table check (Interface document, Slot-time bound) equals the
  measured slot counter on every table run, but three steps of its derivation are argued,
  not proven: a stall delays later reads by at most its own length, a phase start waits on
  no neighbour's write-back, and slots at experiment boundaries are not bounded apart. A
  table at the bound (`top_slot_accepted`) leaves no margin to 320 cycles, and the shuffled
  random code of `top_random_19` measures 319.
- The processor proofs check where write-backs land only to 20 cycles, which reaches the
  first round's first write-backs but no reused slot. The capture and fold rules of the
  boundary checker run in simulation only (Formal proofs document). Removing the hold of the
  retired X bank until its capture (mutant M45 of release 1.0, whose line coupling memory 3
  rewrote) failed 17 tests of `dv/tests.list` through the commit and boundary checkers, but
  in none of them did an output differ from the model, because the new round's write-back
  still lands after the capture. The same holds for the retired Z bank (M64).
- The chain proofs still cut the processors and the store, and the proofs exclude a reset
  after the first cycle. The soft clear's bound of 101 cycles on the reduced build rests on
  processor latencies of 39 cycles to `issued` and 8 to `drained` (`PROC_ISSUE_LIMIT` and
  `PROC_DRAIN_LIMIT` in `cq_pkg`), which the processor checker asserts in every test and
  which the proofs assume but do not prove. After a clear the proofs let the
  experiment number jump by up to 31, which is argued from the ingest, not proven.
- The reference model has no timing. It cannot tell whether a soft clear met a swap before
  or after the swap took effect, so `top_clear_swap` reads the outcome from the registers
  and sets the model to match, and the held-round swap tests hold the model's round queue
  until the request.
- In the port-level mode the testbench does not check the commit results and the residual
  invariant, the bursts that stop short of a round's end or the tail in every cycle, and
  tests that need a shift count, the end of a soft clear or an error response refuse to run
  in it (Verification document).
- The soft clear meets a commit result that the frame unit has not taken only where that
  result is an abort marker retired right behind a final round, which waits 40 cycles on the
  shipped build and 16 on the reduced build while the frame unit forms the round's flips
  (`top_review_clear_offered`, `top_m3_review_clear_offered`,
  `top_reduced_review_clear_offered`, clears starting 4 to 12 cycles into that wait). No test
  leaves a round's result untaken. `top_review_clear_owed`, `top_m3_review_clear_owed` and
  `top_reduced_review_clear_owed` make the same clears while the host memory holds a burst's
  data beats, its answers or both, and every one of their clears met a burst still owing
  them; these tests were not run on a planted fault. A held feed-forward port alone never leaves a result waiting, because the output
  credits stop the chain first.
- CI misses its aim of about half an hour: the last run took 54.9 minutes, 29 of them in
  `make coverage`, which runs every test again under Verilator.
- Mutants M26 and M27 (store padding entries past the window) are waived with their
  reasons in `dv/mutants/mutants.tsv`, so no further waiver is left. `dv/coverage/notes.rst`
  lists the code that no test reaches and the stimulus that would reach it.
- The stimulus-file tests, the saturation and enable tests and the comparison with the
  NumPy model run on the shipped build only, and the reduced tests apply the shipped
  build's latency limit.
- A write response with no burst in flight is ignored, `bid` is not checked, and EXOKAY
  counts as an error.
- The rule that every FRESH read of a soft round's measurement block comes from processor
  0's layer at position 0 is asserted in every top-level test (`cq_boundary_props_checker`)
  but not proven. The proofs show by induction that a measurement read of processor 0's
  position-0 layers finds exactly the bin buffer entry of its own round (`a_soft_bins_own`,
  tasks `reads` and `scoreboard`; bounded at 20 cycles in task `writes`), and they cut the
  ingest, so they show which entry a read finds, not the bin values.
- The soft fixed-point against floating-point ratio (1.224) meets its limit of 1.25 by a
  small margin, and the 95 % intervals of the two failure rates overlap widely.
- The register-file macro of the bin queue has a Liberty at the typical corner only, so its
  paths are timed at typical while the cells are timed at the slow corner. Its simulation
  model (`dv/models/`) is written from the macro's pin list, not taken from the kit.
- The NumPy models know only the shipped sizes, so the reduced build's soft rounds are
  checked against the reference model alone. `sw/cq_regs.h` describes the shipped build's
  soft round layout only.
- The mutant runner recognizes a started test by the first line of its baseline log. A
  simulator warning that names a file path on that line makes every mutant of that test
  read as not run, as a testbench declaration order once did.
- Coupling memory 3: the memory-3 terms of the slot-time bound (barrier wait, fold hold and
  capture hold) are argued upper bounds, not proven, and are conservative: the largest
  memory-3 code is bounded at 309 cycles and measures 306. The bound equals
  `dv/scripts/cq_slot_tables.py` and the reference model on every stored table, and stayed
  at or above the measured slot time on every memory-3 table run. The tables of
  `cq_slot_tables.py` depend on `PROC_DRAIN_LIMIT` and the commit walk's latency, and must be
  written again when either changes.
- Coupling memory 3: the argument that the kept FRESH mask outlives both captures of the
  retired round (Microarchitecture, Message and posterior store) assumes a valid newest
  descriptor, whose syndrome copy or Z capture holds the next shift. With an aborted or empty
  round at position 11 nothing holds that shift, and only the length of the empty slot keeps
  the captures first. The shortest such slot seen was 34 cycles, and the latest late capture
  came 13 cycles after its shift.
- Coupling memory 3: the reference model has no timing, so a capture that misses a late
  write-back shows only where that write-back changes a sign; the commit and boundary
  checkers assert the capture rule in every test. On the reduced build both kinds of table
  capture after all phase B drains, so the proofs do not tell the two capture rules apart,
  and the shipped rules are checked in simulation only. Mutant M64 (no hold of the retired Z
  bank) is caught by the checkers only, and no stimulus can make it change an output. Only
  processor 0 reads the new round's Z bank, in phase B, which starts after every phase B
  drain of the slot before. Its first read therefore comes at least three cycles after the
  Z capture, and the hold never refuses a read. The hold of the retired X bank is not
  covered by a mutant row since M45 left the table. On a copy without it, three memory-3
  tests changed no output: reads of the new round's X bank were accepted up to 3 cycles
  before the X capture, and their first write-back landed 4 cycles after it on the reduced
  build (11 on the shipped build), so the margin that the hold protects is thin.
- Coupling memory 3: the commit checker and the sequencer checker each derive the
  processors whose drains a capture waits for from the window shape (`WINDOW`, `COUPLING`
  and `SPAN`), independent of the sequencer's `CAPTURE_PROC_FIRST`, and each holds its own
  copy of that formula. On a copy with the constant set to `NUM_PROC - 1`,
  `a_capture_after_writers` fails `top_m3_row_h3`, `top_m3_backlog` and
  `top_m3_reduced_backlog`.
- The issue barrier at the oldest position (`issued` waits until every layer opened on the
  check round at position 11 has written its row, Microarchitecture, Hazards) shows in the
  decoded outputs only with codes whose last live X layer of a final round at position 11 has
  fewer entries than the layer before (`random_m3_20`, `random_14`). On a copy without the
  barrier's term (mutant M71), `top_m3_review_oldest_markers`, `top_review_oldest_markers` and
  `top_m3_review_oldest_flush` differ from the model, while on `largest_m3` and `reduced_m3`
  the late message write lands in the shift's own cycle and only the boundary property and
  store checkers fail (`top_m3_review_oldest_flush_largest`,
  `top_m3_reduced_review_oldest_markers`, `top_m3_aborts`, `top_m3_reduced_aborts`). No
  memory-2 test on `largest` or on the reduced build reached the hazard on that copy.
- Coupling memory 3: `random_m3_07` measures exactly its bound of 312 cycles when
  backlogged (`top_m3_review_slot_random_07`), so the bound has no margin on that table.
- Coupling memory 3: the memory-3 accuracy ratio (1.164 at p = 0.005) meets 1.25 within
  sampling noise, and the circuit-level fault model is simplified (one fault point a round,
  no hook or ancilla faults, independent sides, one probability for every class). The table
  check still does not refuse a check row with more than 8 data or 2 measurement entries, as
  before, because legal release tables have such rows.
- Coupling memory 3: a table swap now also waits until every started phase has drained, so
  that a change of the capture rule never meets a phase in flight. A memory-2 swap can take
  effect a few cycles later than in release 1.0. No slot time or decoded bit changes.
- Coupling memory 3: the synthesis summary asked for the soft prior tables in every design
  since soft readout, which stopped the processor's layout at synthesis. It now asks for them
  only in the whole block.
- The ingest keeps a copy of the round queue's read pointer for the bin array
  (`round_queue_read_copy_q`), which the ingest checker asserts equal to the pointer. The
  copy keeps the register file macros' address pins off the head select into the
  sequencer, which otherwise missed the clock by 81.9 ps in `make synth`.
- Repeated code left after a scan of the tree for repeated lines: the port lists of the top,
  the units and their bound checkers, which the house style connects by name. The reset and
  the soft-clear or start branches that set the same registers to the same values
  (`cq_commit.sv`, `cq_cfg_tables.sv`) are kept apart, because the reset is asynchronous.
  Also left are the declarations of the pipeline stages of the slot-time bound, the RAM
  wrappers (one per macro kind), the reset-seen enable that nine bound checkers each write
  out, and the unit testbench and model self-test cases, each of which sets up its own
  stimulus. The random code draws, the code-file fields and register addresses of the
  scripts, the accuracy checks, the fault-count check, the reference model's table window
  decode, the testbench's CTRL word and the table assumptions of the two block proof
  harnesses were each merged into one piece, as were the review tests' copies of the ring
  and memory-3 test steps. The early clear sweep of the review tests stays apart from the
  memory-3 cut sweep, because it plans each clear from the shift before its target. The
  scan listed its 200 largest pairs of the tree and of `rtl/`, and the rest were not looked
  at one by one. It reads no `.svh` file, so the testbench classes were scanned on a copy
  with their files renamed.
- Repeated logic found by reading the RTL, left because the RTL was frozen for the layout of
  the shipped build and not merged since: hand-written queue pointers and levels in
  `cq_proc_read.sv`, `cq_proc_walk.sv`, `cq_window_proc.sv`, `cq_commit.sv` and
  `cq_result_dma.sv`, of which the first two could run on `cq_fifo_ctrl` while the others
  have extra read pointers, read the whole queue or pop late; the write-back rank rule,
  written in `cq_proc_walk.sv`, `cq_cfg_slot_check.sv` and `cq_cfg_slot_memory3.sv`, so the
  slot-time bound could drift from the processor's order without a shared function (the
  table runs compare the bound with the measured slot time); `sat_post` and `sat_prior` in
  `cq_pkg.sv`, which apply one rule to two limits; two copies of the coupling and column
  block match loop and of the shadow table read in `cq_cfg_tables.sv`; the END record body in
  the error record of `cq_obs_frame.sv`; and the size check of `cq_ram_1r1w.sv` and
  `cq_ram_1r2w.sv`. Two bound checkers each build the entering window position and two each
  define `bank_index()`, kept so that each checker stands alone.
