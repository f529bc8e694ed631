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
   * - ``store``
     - random reads and write-backs from four processor ports, overlapping drains, shifts,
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

``make test-long`` runs the continuous test for 20,000 rounds (``dv/tests_long.list``).
``make accuracy`` runs use case 3 of the requirements: the fixed-point and floating-point
NumPy models on 2,000 experiments of 16 rounds.

Mutants
-------

Thirty one-line faults are drawn once from the RTL by ``dv/scripts/draw_mutants.py`` and
kept in ``dv/mutants/mutants.tsv`` with the test that must catch each. They are deliberate
test bugs, applied only to copies of the RTL. ``make mutants`` runs them all, and CI runs
the rows of the units that have their own testbench.
