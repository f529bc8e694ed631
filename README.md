# Collioure-QLDPC

Collioure-QLDPC is a streaming sliding-window decoder for spatially coupled CSS
quantum LDPC codes, written in SystemVerilog for one 480 MHz clock in ASAP7. It
accepts one syndrome round of up to 80 X and 80 Z detectors per microsecond over
AXI4-Stream, keeps a window of twelve rounds, and runs one layered, normalized
min-sum iteration with 5-bit messages on four pipelined window processors each
time a round enters. The oldest round leaves the window as hard decisions, and
the decoder reports the logical-observable flips of every round within thirteen
rounds of its arrival. Rounds can be hard or soft, codes can have coupling
memory up to 3, and a post-processor can explain the detectors that a leaving round leaves
unsatisfied.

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
                  |                                     +-------v-----+   +---------+
                  |                                     |  cq_commit  |<->| cq_post |
                  |                                     +-------+-----+   +---------+
                  |                                     +-------v-----+
                  +<------------------------------------+cq_obs_frame +--> feed-forward
                  |                                     +-------+-----+
                  |                                     +-------v-------+
                  +<------------------------------------+ cq_result_dma +--> AXI4 records
                  |                                     +---------------+
                 irq
```

## Features

- One syndrome round per microsecond per side, with X and Z time-multiplexed on the
  same four processors.
- Coupling memory up to 3 through the blocks H0 to H3, loaded at configuration from
  circulant shifts of size 16.
- Compressed check messages (two minima, an index and the signs) and a per-variable
  memory term on the posterior.
- Active and shadow configuration banks that swap only at an experiment boundary. A
  table check refuses a bank whose slot-time bound exceeds the 320-cycle flush interval.
- Soft rounds of 13 beats (bit 18 of the first beat), which carry a 3-bit reliability bin
  per measurement and mix freely with hard rounds.
- Detection of sequence gaps, short and long rounds and early first rounds, with an
  error record and a clean chain after each.
- Back-to-back experiments, and a flush every 320 cycles after a final round with idle
  input.
- Observable flips on a valid/ready feed-forward port, tagged with the experiment number.
- Round, fault, end and error records written by an AXI4 master into a host ring, in
  bursts of up to four records that never cross a 4 KiB boundary or the ring end, with at
  most four bursts in flight.
- A soft clear that empties the chain, finishes the bursts already issued, and keeps the
  tables and registers.
- APB4 registers, interrupts, error status and counters, with the register header
  `sw/cq_regs.h`.
- An on-chip post-processor (`cq_post`), enabled per bank in `POST_CFG` (0x028) and off at
  reset. When the round leaving the window has unsatisfied detectors on a side, it examines
  up to 32 of the round's own variables in order of their posterior level and index, and
  commits the set that explains the residual. Its folds into the later rounds land between
  the phases of the next slot. Records flag post-processed and unsolved sides, and two
  counters count them. A bank with it off decodes as before, bit for bit and cycle for cycle.

## Building and testing

CI runs this command on a fresh clone through `.ci/run`, which installs what is missing
and sets up Python with galois, NumPy and SciPy in `build/venv`:

```
make -k -j$(nproc) test-long formal coverage mutants test lint elab
```

Under `-j` the test, coverage, proof and mutant runners take their job slots from make, so
the steps run side by side and together never run more jobs than `-j` allows. The steps with
the longest single jobs (the 20,000-round tests, the proofs and the coverage build of the
shipped build) are named first, so that those jobs start early and the short jobs of the
other steps fill the cores around them. Without `-j`, each runner runs up to `JOBS` jobs at
a time (every core by default).

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped and reduced builds, with and without the bound checkers, the proof harnesses, Verible, and a C syntax check of `sw/cq_regs.h` |
| `make test` | every test of `dv/tests.list` in the simulator with assertions on (`TESTS=a,b` for some) |
| `make elab` | the synthesis lint, which refuses latches, combinational loops and undriven or multiply driven nets |
| `make test-long` | the 20,000-round tests of `dv/tests_long.list` |
| `make coverage` | the tests of `dv/coverage/coverage.list` under Verilator, checked against 90 % of lines and branches and the test plan's cover points (`COVERAGE_LIST=dv/tests.list` runs every test) |
| `make formal` | the proofs on the reduced build (Formal proofs document) |
| `make mutants` | every row of `dv/mutants/mutants.tsv` on a copy of the RTL (`make mutants-ci` for the units with their own testbench) |
| `make accuracy` | use case 3 on 2,000 experiments against the floating-point NumPy models |
| `make synth` | synthesis of the shipped build at the slow corner, with the report in `build/synth/summary.rpt` |
| `make pnr` | synthesis, layout and the layout check of the reduced build and one full-size window processor, then `make equiv` and `make gate` |
| `make sim-verilator TEST=name` | one test under Verilator |
| `make tool-versions` | the versions of the tools in use |

All output goes to `build/`. Each test runs in its own folder under `build/test/`, and the
run ends with a line such as `test: 12 passed, 0 failed`.

To add a test, append a line to `dv/tests.list` with its name, its file lists joined by
commas, its top module, its seed and its plusargs. The RTL file lists are `rtl/cq_rtl.f`
(the shipped build) and `rtl/cq_rtl_reduced.f` (two processors, a span of two rounds and
circulants of 4). `rtl/cq_checkers.f` adds the bound checkers, which are for simulation
only. `dv/tb/cq_tb.f` is the top-level testbench, and `dv/tb/cq_tb_ports.f` runs it in a
port-level mode that reads nothing inside the block and so also runs on a netlist. Lint
waivers are kept in `rtl/lint/` and `dv/tb/cq_tb.vlt`, each with its reason.

The shipped build is far past 40,000 cells, so `make pnr` lays out the reduced build
(`cq_top` of `rtl/cq_rtl_reduced.f`) and one window processor at full size
(`cq_window_proc` of `rtl/cq_rtl.f`, which holds the worst paths). Both use
`syn/config.mk` and `syn/cq_top.sdc`, and the port delays count from the clock at one
register of the block (Interface document, Port timing). The shipped build is synthesized
and timed whole by `make synth`. You can also lay it out whole with
`make pnr PNR_DESIGN=full`, which keeps the units of `PNR_UNITS_full` apart so that its
routed netlist is proven unit by unit. That run needs about 16 GB of memory, writes up to
35 GB into its build folder and took 53 minutes on four cores. `make pnr` runs outside CI.

The tools, their versions, the step that each one runs and their run times are listed in
`tools/README.rst`. Known issues are listed in `doc/known_issues.rst`.

## Measured results

Each figure was measured on the shipped build unless another design is named. Targets are
those of the requirements. Latency and acceptance were measured with random feed-forward
backpressure up to 50 % and arrival jitter around the nominal round period. In
`make test-long`, `awready`, `wready` and the host's reads also run at half rate, with write
responses delayed up to 300 cycles.

| Figure | Target | Result | Make target |
| --- | --- | --- | --- |
| Processor slot time, largest reference code, also with shared columns read first | at most 320 cycles | 306 cycles | `make test-long`, `make test` (`top_shared_columns`) |
| Slot time, 20 random codes at the largest limits, half with shuffled rows | at most 320 cycles | 306 to 319 cycles | `make test` (`top_random_*`) |
| Table check at the 320-cycle limit | bound 320 accepted, above refused | slowest accepted table measures 320, bounds of 321, 326 and 336 refused with the active table kept | `make test` (`top_slot_accepted`, `top_slot_refused`, `top_slot_review_shared`, `top_slot_worst`) |
| Experiments across 8 swaps between random codes | bit-exact | every output matched, slot time 185 to 263 cycles | `make test` (`top_mixed_swaps_*`) |
| Round acceptance, 20,000 rounds | within 480 cycles | 7 cycles worst, mean 3 | `make test-long` |
| Observable latency after the last beat, 20,000 rounds | at most 6,080 cycles | 5,728 cycles worst, mean 5,421 | `make test-long` |
| Records of 20,000 rounds through the ring | bit-exact, none lost | 80,848 records in 21,290 bursts (466 split at 4 KiB), all matched | `make test-long` |
| Final round with idle input to the end record's write response, half-rate bus | at most 3,840 cycles | 3,738 cycles | `make test` (`top_ring_flush_latency`) |
| Same, post-processor off, write responses delayed up to 150 cycles | at most 3,840 cycles | 3,836 cycles. The end record's address comes at 3,668 to 3,669, which leaves the bus 171 cycles from the address to the response, and 107 with the post-processor active on the final round (derived, see known issues) | `make test` (`top_ring_flush_latency_slow_bus`, `top_ring_flush_latency`) |
| Boundary cost, first round arriving during a flush slot | the rest of that slot | 220 cycles worst over 8 arrival points | `make test` (`top_boundary_costs`) |
| Boundary cost, first round at the nominal rate after a final round | at most one slot time (308 cycles) | 53 cycles | `make test` (`top_boundary_costs`) |
| Boundary cost, first round after the flush has stopped | none beyond the 4-cycle path of any round | 0 extra cycles | `make test` (`top_boundary_costs`) |
| Boundary cost, back to back with no idle input | none | 301-cycle entry gap at the boundary, 304 inside | `make test` (`top_boundary_costs`) |
| Soft rounds, 20,000 rounds: slot time, acceptance, latency and records | 320, 480 and 6,080 cycles, records bit-exact | 306, 25 and 5,728 cycles worst, 80,872 records matched | `make test-long` (`top_soft_continuous_long`) |
| Soft rounds, both sides, backpressure up to 50 % | 320, 480 and 6,080 cycles | 306, 22 and 5,717 cycles worst | `make test` (`top_soft_continuous`) |
| Soft and mixed rounds against the NumPy model's files | bit-exact | every commit matched | `make test` (`top_stim_soft`, `top_stim_mixed`, `top_stim_meas_shift`) |
| Memory-3 codes with hard and soft rounds, aborts, swaps, resets and soft clears | bit-exact | every output matched in the 68 `top_m3_*` tests | `make test` (`top_m3_*`) |
| Memory-3 stimulus files against the NumPy model's files | bit-exact | every commit matched | `make test` (`top_m3_stim_largest`, `model_selftest`) |
| Slot time, largest memory-3 code (`largest_m3`) | at most 320 cycles | 306 cycles, bounded at 309 | `make test-long` (`top_m3_continuous_long`) |
| Slot time, 20 random memory-3 codes | at most 320 cycles | 303 to 312 cycles, bounds 308 to 318 | `make test` (`top_m3_random_*`) |
| Slot time with a backlog (`random_m3_03`, `random_m3_07`, `reduced_m3`) | at most 320 cycles and the bound | 313 of 318, 312 of 312, 58 of 70 | `make test` (`top_m3_review_slot_*`, `top_m3_reduced_review_slot_bound`) |
| Memory-3 tables at the slot-time bound | accepted up to 320, refused above | bound 320 accepted (316 measured), 321 refused | `make test` (`top_slot_m3_accepted`, `top_slot_m3_refused`) |
| Memory-3 code, 20,000 rounds, a quarter soft: acceptance, latency and records | 480 and 6,080 cycles, records bit-exact | 23 and 5,760 cycles worst, 80,849 records matched | `make test-long` (`top_m3_continuous_long`) |
| Post-processor on and active, memory-3 code, 20,000 rounds, a quarter soft: slot time, acceptance, latency and records | 320, 480 and 6,080 cycles, records bit-exact | 306, 22 and 5,793 cycles worst, 80,840 records matched; every round post-processed, 19,910 on both sides, 35,135 sides solved and 4,775 unsolved | `make test-long` (`top_post_continuous_long`) |
| Memory-3 final round with idle input | at most 3,840 cycles | 3,704 cycles | `make test` (`top_m3_flush_latency`) |
| Memory-3 boundary costs, flush slot and back to back | the rest of the slot, and none | 199 cycles (bound 307), and 0 extra | `make test` (`top_m3_boundary_costs`) |
| Fixed-point against floating-point failure rate, p = 0.003 | at most 1.25 | 1.031 (3.35 % against 3.25 %) | `make accuracy` |
| Same, soft rounds at p = 0.008 | at most 1.25 | 1.224 (4.10 % against 3.35 %) | `make accuracy` |
| Soft against hard rounds, fixed point, p = 0.003 | soft lower | 0.70 % against 3.60 % | `make accuracy` |
| Same as the first, memory-3 code under its circuit-level model, p = 0.005 | at most 1.25 | 1.164 (3.20 % against 2.75 %) | `make accuracy` |
| Post-processor on, every round leaving detectors on both sides, half the rounds as a backlog: slot time against the table check's bound | at most 320 cycles and the bound | 306 of 306 (`largest`), 306 of 309 (`largest_m3`), 54 of 78 (`reduced`), 58 of 86 (`reduced_m3`); 60 of 60 rounds post-processed on both sides in the shipped tests | `make test` (`top_post_every_round`, `top_post_m3_every_round`, `top_post_reduced_every_round`, `top_post_reduced_m3_every_round`) |
| Post-processor, job to result and added latency from a round's last walk to its result | at most 64 cycles added | job to result 42 cycles worst (14 reduced); added latency 44 cycles worst over every post-processor test | `make test` (`top_post_*`, `top_stim_post_*`) |
| Post-processor on, every decoded output and record against the reference model and the NumPy model's files, hard, soft and memory-3 banks, aborts, swaps, soft clears and resets | bit-exact | every output matched | `make test` (`top_post_*`, `top_stim_post_*`) |
| Post-processor on, 20 random codes (10 memory-2, 10 memory-3) | at most 320 cycles, bit-exact | 303 to 311 cycles, every output matched | `make test` (`top_post_random_*`, `top_post_m3_random_*`) |
| Post-processor active on the final round, fault records on, memory-3 bank, half-rate bus | at most 3,840 cycles | 3,745 cycles worst | `make test` (`top_post_m3_flush_latency`) |
| Boundary costs with the post-processor on | as without it | 220 cycles worst in a flush slot (bound 308), 53 at the nominal rate, 0 extra back to back | `make test` (`top_post_boundary_costs`) |
| Table with a short phase B, bound decided by the post-processor's term | slot time within the bound | 43 of 105 (shipped), 28 of 59 (reduced) | `make test` (`top_post_short_phase_b`, `top_post_reduced_short_phase_b`) |
| Fixed-point against floating-point failure rate with the post-processor on, p = 0.003 | at most 1.25 | 1.286 (9 against 7 failures, missed, see known issues) | `make accuracy` |
| Same at p = 0.008, where the floating-point model fails 4.1 % | at most 1.25 | 1.098 (90 against 82) | `make accuracy` |
| Fixed-point failures and rounds left with unsatisfied detectors, post-processor on against off, p = 0.003 | on lower | 0.45 % against 3.35 %, 0 against 333 of 32,000 rounds | `make accuracy` |
| Message, posterior and prior storage | at most 131,072 bits | 129,994 bits, the post-processor's levels and settings included (arrays and soft prior tables 125,504) | `make synth`, with the rest counted in the Decoder document (Storage) |
| Reliability bins, input data | listed apart | 480-bit assembly register, 7,680-bit bin queue in 11 macros, 1,920-bit bin buffer | `make synth` |
| Cell and macro area | reported | 134,132.0 µm² of cells, 906.5 µm² of macros (11 `fakeregfile_32x46`) | `make synth` |
| Post-processor and its capture path | at most 8 % of the cell area | 11.8 % (15,864.6 µm² over the 118,081.8 µm² of the same tree without it, missed), measured when the post-processor was added and not again since | `make synth` |
| Setup slack, slow corner, ideal clock of 2,083 ps | no negative slack | +51.3 ps (worst in the result DMA's next record address); the synthesis estimate of the layout meets the clock with 0 ps to spare | `make synth` |
| Synthesized reduced build from unknown flops | passes, control outputs known | `top_reduced_smoke_ports` passed | `make pnr` (`make gate`) |
| Chain and ingest proofs | proven | 49 chain assertions (post-processor off in `safety`, `flush_local` and `flush`, free in `clear`) and 24 ingest assertions proven unbounded; the post-processor's enabled path in `post_path` bounded at 40 cycles (3 assertions) | `make formal` |
| Processor proofs | proven | 23 assertions proven unbounded, 6 bounded at 20 cycles | `make formal` |
| Line and branch coverage of `rtl/*.sv`, from the 17 tests of `dv/coverage/coverage.list` | at least 90 % each | 99.5 % of lines (3,368 of 3,385), 99.1 % of branches (1,746 of 1,761) | `make coverage` |
| Test plan cover points | every one hit | 54 of 54 | `make coverage` |
| Mutants (68 rows: 50 before the post-processor, 17 on its lines and the hand-written M90 on the correction live bits) | killed or proven equivalent, at most two waived | 61 killed, 5 proven equivalent (M21, M30, M59, M61, M87), 2 waived (M26, M27) | `make mutants` |
| CI steps on 2 cores: the make line of `.ci/run` on a fresh export of the repository, held to cores 0 and 1 by `taskset -c 0,1` | about 30 minutes on 8 cores, under 100 on 2 | 66.6 minutes (3,997 s, exit 0) with 132 minutes of processor time, against 70.2 minutes for the same steps run one after another with `JOBS=2`. About 18 minutes expected on 8 cores from the processor time, not measured (known issues) | `make -k -j2 test-long formal coverage mutants test lint elab` |
| CI run (`.ci/run` on a fresh clone, empty HOME, 8 cores) | about 30 minutes on 8 cores | 16.4 minutes (982 s, exit 0), 252 of 252 tests and the four long tests passed, every proof passed, while a router job used up to 2 cores | `.ci/run` |

The layouts below are of the present RTL and constraints, at the slow (WC) and fast (BC)
corners with a 2,083 ps clock, the port loads and input drives of the Interface document
(Port timing) included. The shipped build's layout ran with an earlier form of the netlist
hooks, and its proof was taken on a netlist written again from its database with the present
hooks (`tools/README.rst`).

| Figure | Target | Reduced build (`make pnr`) | Processor (`make pnr`) | Shipped build (`make pnr PNR_DESIGN=full`) |
| --- | --- | --- | --- | --- |
| Unrouted signal nets | none | 0 of 86,144 | 0 of 47,334 | 0 of 1,265,833 |
| Opens, router DRC and antenna violations | none | 0 | 0 | 0 |
| Setup slack, WC and BC | no negative slack | +503.3 and +680.8 ps | +276.5 and +861.9 ps | +32.4 and +616.2 ps |
| Hold slack, WC and BC | no negative slack | +30.7 and +6.8 ps | +40.3 and +9.3 ps | +34.2 and +1.9 ps |
| Routed clock latency, WC | reported | 191.0 to 224.1 ps | 138.9 to 164.9 ps | 599.6 to 857.8 ps |
| Routed clock latency, BC | reported | 113.7 to 137.2 ps | 85.5 to 105.4 ps | 344.9 to 495.0 ps |
| Hold buffers | reported | 15,129 | 4,607 | 184,781 |
| Cells after synthesis | reported | 66,258 | 35,196 | 924,240 |
| Standard cells placed | reported | 88,170 on a 24,803 µm² core | 45,913 on a 11,214 µm² core | 1,284,406 on a 271,151 µm² core |
| Ports with a minimum and a maximum delay (50 and 625 ps at both corners), each output loaded with 4 fF and each input driven by a BUFx2 | every port but the clock | 135 inputs and 227 outputs | 2,274 inputs and 659 outputs | 135 inputs and 275 outputs |
| Routed netlist against the RTL | proven equal | proven | proven | 36 of 38 modules proven, two processors not equal at an output bit that no unit reads (known issues) |
