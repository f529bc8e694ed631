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

The store, the window processor and the result DMA have unit testbenches of their own, each
with a model of its unit written from the interface contract. The other units are covered by
the top-level tests.

The result DMA testbench (``dv/unit/result_dma``) drives the record port with results of one
to five records, the ring settings and head as the register block and the host would, and
the soft clear as the sequencer does. Its AXI4 slave holds ``awready`` and ``wready`` low at
random (up to half the cycles), delays each write response by up to a few hundred cycles,
and answers chosen bursts with SLVERR or DECERR. The model (``cq_result_dma_model_pkg``) is
written from :doc:`interface` (Record ring). It binds buffered records to each new address,
checks the address, the size and the reason for a short burst, every W beat, the tail, the
written, dropped and error counts, ``idle`` and ``dma_seq_busy``. It also fails a test when a
burst that the rules allow waits more than 16 cycles with the bus free. A host process reads
the ring up to the tail and compares every record with the one the model expects there. Bound checker modules (``rtl/checkers``) hold the concurrent assertions on every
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
   * - ``result_dma``
     - bursts cut by every 4 KiB offset, the ring end and 0 to 3 free records, results
       ending inside a burst, rings of 4 to 2^20 records, the head written as the tail moves,
       a full ring, SLVERR and DECERR on the first, second and last of four bursts in flight,
       the error cleared with responses owed, in and after the cycle of another failure, a
       late failure during the restart wait, ``awready`` held until W beats arrive, soft
       clears with bursts in flight and with the error set, reset in mid-burst, ring
       restarts while idle, in the error state and in the cycle a record is taken, then
       random failures, error clears and soft clears under traffic
     - every burst, beat and record read by the host against the DMA model, the tail, counts,
       ``idle`` and ``dma_seq_busy``, exact drop counts and tail after each error
   * - ``result_dma_error_race``
     - a failing response one to six cycles after an OKAY response frees a place in flight,
       with four bursts of records waiting in the buffer
     - no burst issued from records that the failure discards, drop counts and tail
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

Mutants
-------

Thirty one-line faults are drawn once from the RTL by ``dv/scripts/draw_mutants.py`` and
kept in ``dv/mutants/mutants.tsv`` with the test that must catch each. They are deliberate
test bugs, applied only to copies of the RTL. ``make mutants`` runs them all, and CI runs
the rows of the units that have their own testbench (``make mutants-ci``). A row whose line
has gone from the RTL leaves the table, and a later draw adds a row in its place. Survivors
that cannot change any output are proved equivalent with a proof file beside the table
(``dv/mutants/<id>.eqy``), which the runner repeats on every run.

Not covered yet
---------------

The review cases R4, R5 and S4 are tested on the DMA alone (``result_dma``). The end
record's write after a final round is not timed, and the held feed-forward transfer of R4
has no test of its own. A swap request that
meets a first round already at the head of the round queue is not tested, because the model
cannot see when a round reaches the head. The testbench therefore waits for the window to
empty after a swap before it requests the next one. When a bound assertion fails, the
testbench still prints its own verdict, and only the simulator's exit status marks the
failure, which the test runner reads. Line, branch and cover-point coverage are not
measured yet, and no formal proof has been written.
