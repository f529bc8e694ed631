Verification
============

The block is verified against one transaction-level reference model, a SystemVerilog class
written from :doc:`decoder` and :doc:`interface` without reading the RTL. A second,
independent implementation of the same schedule in NumPy checks the model. Where the model
and the RTL disagree, the specification decides which one is fixed.

Environment
-----------

The top-level testbench (``dv/tb``) is class-based and self-checking. It contains a round
generator, an AXI4-Stream driver with random idle beats and arrival jitter around the
nominal 480-cycle round period, an APB driver that loads code tables from
``dv/tests/cases/*.apb``, a feed-forward monitor with random ready backpressure, and two
internal monitors. One watches the commit result between the commit unit and the frame
unit, and the other watches the record port in front of the result DMA. The scoreboard
compares every feed-forward transfer, commit result and record bit for bit with the
model's queues, and checks the residual invariant and that every accepted round commits
once, in order. A cycle watchdog fails a test that stops making progress.

The reference model (``dv/model``) takes every APB write and every accepted stream beat,
and runs the sequential schedule of :doc:`decoder`. Its own test (``model_selftest``)
compares it with the NumPy model (``dv/scripts/cq_decoder.py``) on the committed stimulus
files.

The store and the window processor have unit testbenches of their own, each with a model of
its unit written from the interface contract. The other units are covered by the top-level
tests. Bound checker modules (``rtl/checkers``) hold the concurrent assertions on every
handshake, queue, the scoreboard and the barriers, and they are on in every test.

Tests
-----

Every test runs on a fixed seed and ends with ``TEST PASSED`` or ``TEST FAILED``.
``make test`` runs the list in ``dv/tests.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``model_selftest``
     - committed stimulus files on the largest, phenomenological and small codes
     - model against the NumPy model, round by round
   * - ``store``, ``store_reduced``
     - shipped and reduced builds: random reads and write-backs from four processor ports, overlapping drains, shifts,
       captures, folds and read blocks
     - every read value and capture against the store model
   * - ``window_proc``
     - single layers, layers that share columns, every block state, every dead-edge rule,
       saturation, fold-busy hold, a random table at the largest size
     - bank contents and messages after each phase against a layer model
   * - ``top_smoke``
     - small code, two experiments
     - bit-exact outputs
   * - ``top_continuous``
     - largest code, both sides, 200 rounds of random syndromes, 50 % feed-forward
       backpressure, arrival jitter
     - bit-exact outputs, invariants, slot time, latency and acceptance against their limits
   * - ``top_zero``
     - all-zero syndromes
     - bit-exact outputs, no flips
   * - ``top_first_round``
     - experiments of one and two rounds, at the nominal rate, after idle gaps and as a
       backlog
     - bit-exact outputs
   * - ``top_shared_columns``
     - a table ordered so that consecutive layers read shared columns first
     - bit-exact outputs under scoreboard stalls
   * - ``top_back_to_back``
     - back-to-back experiments at the nominal rate with jitter and after idle gaps
     - bit-exact outputs, latency of a final round with idle input
   * - ``top_errors``
     - gap, short round, long round and early first round in mid-experiment
     - abort transfers and error records, nothing of an aborted experiment commits later
   * - ``top_swap``
     - swaps after reset, after an abort and between experiments, refused tables, table
       writes while a swap is pending
     - bit-exact outputs with the right table, ``pslverr`` and refusal bits
   * - ``top_reset``
     - ``rst_n`` in mid-traffic, then an access in the first cycle after reset
     - port behaviour in reset, bit-exact outputs after it

   * - ``top_stim_largest``, ``top_stim_zero``, ``top_stim_pheno``, ``top_stim_small_b2b``
     - the committed stimulus files
     - bit-exact outputs, and every commit also against the NumPy model's expected file
   * - ``top_backlog``
     - rounds sent as fast as they are accepted, feed-forward held half the time
     - bit-exact outputs with a round waiting at every barrier
   * - ``top_continuous_errors``, ``top_ff_bursts``
     - random input errors, long feed-forward holds
     - bit-exact outputs, abort handling under load
   * - ``top_saturation``
     - extreme normalization, strength and prior settings
     - bit-exact outputs at the saturation limits
   * - ``top_continuous_small``, ``top_continuous_nomem``
     - the small code and the largest code without the memory term
     - bit-exact outputs
   * - ``top_short_first_layer``
     - a first layer after each barrier that drains quickly
     - bit-exact outputs, no dropped or colliding write
   * - ``top_h1_only_block``
     - a column block that only H1 reaches
     - bit-exact outputs, FRESH blocks committed as no fault
   * - ``top_enable_toggle``
     - ``CTRL.enable`` switched off and on, registers polled under traffic
     - bit-exact outputs, counters

``make test-long`` runs the continuous test for 20,000 rounds (``dv/tests_long.list``).
``make accuracy`` runs use case 3 of the requirements: the fixed-point and floating-point
NumPy models on 2,000 experiments of 16 rounds.

Cover points
------------

The cover points are cover properties in ``dv/tb/cq_cover.sv``, which is bound into
``cq_top`` and watches its ports, the nets between its units and a few names inside the
sequencer and the store. ``make coverage`` fails when any point of this table has no hit in
the merged data of the passing tests, or when the cover module holds a point that the table
does not name. The result DMA points watch only the AXI4 master and the APB writes, so that
they hold for any implementation that follows :doc:`interface`.

.. list-table::
   :header-rows: 1

   * - Cover point
     - What it watches
     - Test that hits it
   * - ``cov_first_round``
     - a first round enters the chain, so H1 and H2 see nothing for it
     - ``top_smoke``, ``top_first_round``
   * - ``cov_one_round_experiment``
     - a round that is both first and final enters the chain
     - ``top_first_round``
   * - ``cov_final_perfect``
     - a final round with no detection event enters the chain
     - ``top_zero``, ``top_stim_zero``
   * - ``cov_zero_stream``
     - a final round ends an experiment of two or more rounds in which no round had a
       detection event
     - ``top_zero``, ``top_stim_zero``
   * - ``cov_swap_back_to_back``
     - a swap takes effect for a first round that waited at the head of the round queue
       while the previous experiment was still in the chain
     - ``top_swap``, ``top_reset``
   * - ``cov_first_during_flush``
     - a first round enters after at least one flush shift of the previous experiment
     - ``top_back_to_back``
   * - ``cov_shared_column_stall``
     - a processor's read waits on a write-back still pending for the same column block
     - ``top_shared_columns`` and every other top-level test
   * - ``cov_shared_column_forward``
     - a read of a pending column block is served by the write-back in the same cycle
     - ``top_shared_columns``
   * - ``cov_abort_gap``
     - an abort with the gap cause leaves the commit unit
     - ``top_errors``
   * - ``cov_abort_short``
     - an abort with the short-round cause leaves the commit unit
     - ``top_errors``
   * - ``cov_abort_long``
     - an abort with the long-round cause leaves the commit unit
     - ``top_errors``
   * - ``cov_abort_early_first``
     - an abort with the cause first round before final leaves the commit unit
     - ``top_errors``
   * - ``cov_record_credit_out``
     - the chain needs to shift out a round while fewer record credits than one round's
       records are left
     - pending the result DMA (record backpressure)
   * - ``cov_ff_credit_out``
     - the chain needs to shift out a round while no feed-forward credit is left
     - ``top_errors``, ``top_ff_bursts``
   * - ``cov_ff_backpressure``
     - ``ff_valid`` is high and ``ff_ready`` low
     - ``top_continuous``
   * - ``cov_stream_backpressure``
     - ``s_axis_tvalid`` is high and ``s_axis_tready`` low out of reset
     - ``top_backlog``
   * - ``cov_dma_ring_wrap``
     - a burst address returns to ``RING_BASE`` after an earlier burst
     - pending the result DMA
   * - ``cov_dma_page_split``
     - a burst shorter than four records ends on a 4 KiB boundary that is not the ring end
     - pending the result DMA
   * - ``cov_dma_error_response``
     - a write response other than OKAY
     - pending the result DMA
   * - ``cov_dma_restart``
     - a burst address after a response error and the clearing write of
       ``ERR_STATUS.DMA response error``
     - pending the result DMA
   * - ``cov_soft_clear_mid_burst``
     - a write of ``CTRL.soft_clear`` while a burst's W beats are in progress
     - pending the result DMA

Mutants
-------

Thirty one-line faults are drawn once from the RTL by ``dv/scripts/draw_mutants.py`` and
kept in ``dv/mutants/mutants.tsv`` with the test that must catch each. They are deliberate
test bugs, applied only to copies of the RTL. ``make mutants`` runs every row in CI, and
``make mutants-ci`` runs only the rows of the units that have their own testbench. Each
mutant is run against its own test with a wall-clock limit of four times that test's
baseline run, and at least 120 seconds. A test failure or the testbench's cycle watchdog
kills a mutant. A copy that does not build or runs past the wall-clock limit is not run,
and the run then fails. A row whose line
has gone from the RTL leaves the table, and a later draw adds a row in its place. Survivors
that cannot change any output are proved equivalent with a proof file beside the table
(``dv/mutants/<id>.eqy``), which the runner repeats on every run.

Not covered yet
---------------

The result DMA, the record ring and the soft clear are not built, so the review cases R4,
R5 and S4 have no test, and the end record's write after a final round is not timed. The
testbench's ring memory model and burst checks exist but have never run. A swap request that
meets a first round already at the head of the round queue is not tested, because the model
cannot see when a round reaches the head. The testbench therefore waits for the window to
empty after a swap before it requests the next one. When a bound assertion fails, the
testbench still prints its own verdict, and only the simulator's exit status marks the
failure, which the test runner reads. Line, branch and cover-point coverage are not
measured yet, and no formal proof has been written.
