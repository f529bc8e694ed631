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
                 irq                                            |
                                                         result DMA (AXI4)
```

## Features

- One syndrome round per microsecond per side, X and Z time-multiplexed on the
  same processors.
- Coupling memory up to 2 through the blocks H0, H1 and H2, loaded at
  configuration from circulant shifts of size 16.
- Compressed check messages (two minima, an index and the signs) and a
  per-variable memory term on the posterior.
- Active and shadow configuration banks that swap only at an experiment boundary.
- Detection of sequence gaps and short rounds, with an error record and a clean
  chain after each.
- Back-to-back experiments, and a flush every 320 cycles when the input is idle
  after a final round.
- Observable flips on a valid/ready feed-forward port, tagged with the
  experiment number.
- APB4 registers, interrupts, error status and counters. The register header for
  software is `sw/cq_regs.h`.

## Building and testing

The test command is:

```
make lint test elab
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
in `build/venv`, and runs the test command on a fresh clone.

The tools, their versions and the step that each one runs are listed in
`tools/README.rst`.

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Cell area | reported | not yet measured | `make synth` |
| Macro area | reported | not yet measured | `make synth` |
| Message, posterior and prior storage | at most 128 kbit | not yet measured | `make synth` |
| Worst setup slack at the slow corner | no negative slack at 2,083 ps | not yet measured | `make synth` |
| Round acceptance | within 480 cycles | not yet measured | `make test` |
| Observable latency after the last beat | at most 12 x 480 + 320 cycles | not yet measured | `make test` |
| Record after a final round with idle input | within 11 flush slots | not yet measured | `make test` |
| Fixed-point logical failure rate | at most 1.25 times the model's | not yet measured | `make test` |

## Known issues

Tests that fail for a known reason are listed in `dv/known_issues.list`, one a
line with the reason. Other known issues:

- Result DMA not built: master ports driven idle.
