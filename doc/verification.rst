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
``dv/tests/cases/*.apb``, a feed-forward monitor with random ready backpressure, and three
internal monitors. One watches the commit result between the commit unit and the frame
unit, one watches the record port in front of the result DMA, and one counts the window
shifts at the store's shift port (``seq_store_shift``). The scoreboard
compares every feed-forward transfer, commit result and record bit for bit with the
model's queues, and checks the residual invariant and that every accepted round commits
once, in order. A cycle watchdog fails a test that stops making progress.

The acceptance limit (480 cycles from the first beat) and the latency limit (12 x 480 + 320
cycles from the last beat) of use case 1 are checked only where rounds arrive at the
nominal rate. A test that queues a backlog (``+asap``), toggles ``CTRL.enable`` or holds the
feed-forward port in long bursts turns both checks off and prints the figures only, because
a queued round waits for every round ahead of it. ``top_m3_backlog``, for example, prints
latencies above 8,000 cycles.

Soft rounds
~~~~~~~~~~~

The round generator makes a share of the rounds soft (``+soft_percent``, 0 by default) and
draws the bins of their measurement variables in one of three ways, chosen with ``+bins``:

* ``uniform``, every bin from 0 to 7 with equal weight,
* ``low``, a share ``+low_bins`` (percent) of the bins from 0 to 2 and the rest from 3 to 7,
* ``readout``, a reading around +1 with a standard deviation of ``+readout_sigma``
  thousandths (350 by default), binned by its magnitude in quarters, so a reading below 0.25
  gets bin 0 and one of 1.75 or more bin 7.

A negative reading also flips the reported outcome of the check that the variable's H0
entry reaches, while the true syndrome carries on to the next round unflipped, so a
measurement error and its low bin sit on the same variable whatever the measurement shifts
are. Final rounds get bins but no such flip. With ``+bin_spare_bits`` the reserved top bit
of every nibble is set at random. A test can also force each round hard or soft.

The code image holds the soft prior window (``0xC00``) beside the other tables.
``+soft_table=ramp`` gives bin ``n`` of side ``s`` the prior ``2 + s + 3n``, and
``+soft_table=random`` draws every prior from -31 to 31. An image that sets no soft prior
writes nothing to the window, so the hard tests load the same words as before.
``+meas_shift=n`` adds ``n`` to the shift of every measurement entry of the loaded code,
modulo the circulant size.

A line of a stimulus file is ``seq first final x_syndrome z_syndrome`` for a hard round,
all in hexadecimal. A soft round's line has two more columns, ``x_bins`` and ``z_bins``, each
the side's bin nibble payload as one hexadecimal number, exactly as the stream carries it
(320 bits in the shipped build and 32 in the reduced build, nibble 0 in the lowest bits).

Host memory and ring
~~~~~~~~~~~~~~~~~~~~

The AXI slave on the record bus (``cq_axi_memory.svh``) is the host memory. It drives
``awready`` and ``wready`` at random, answers each burst after a random delay, and can
hold addresses, data or responses, answer a chosen burst with SLVERR or DECERR, or answer
only in the cycle that a ``RING_HEAD`` write completes. Beside the memory it keeps the ring
state that the block must show, from the rules of :doc:`interface` (Record ring, Write
errors): the tail, the issue pointer, the error state, the bursts of a failed group, the
records that the block holds but has not issued, and the records dropped and written.

Every record that leaves the frame unit is taken with the model's value of that record.
Each burst address takes the oldest records held, and the testbench checks against it:

* the fixed fields, 1 to 4 whole records, ``wlast`` and the strobes,
* the address against the issue pointer, and the four limits (four records, the 4 KiB
  boundary, the end of the ring and the free room behind the host's ``RING_HEAD``),
* that a burst shorter than every limit ends at the last record of a round or abort,
* at most four bursts in flight, and no address while the error is set (apart from one
  issued in the cycle after the failing answer, which joins the failed group), while a
  failed group still owes answers, or during a soft clear (apart from one issued in the
  cycle after the ``CTRL`` write, which completes as issued),
* every W beat against the record that the burst took, with no gap inside a burst once its
  first beat has gone,
* ``bready`` high whenever the block is out of reset,
* every ring settings write taken only with the ring idle and a size from 2 to 20, where a
  record or an answer in the cycle of the write or the one before allows either outcome.

An OKAY answer exposes the burst's records and moves the expected tail. The block's tail
(the ``RING_TAIL`` source) is compared with the expected tail in every cycle, with a lag of
up to two cycles, so that a record is never exposed before its answer. The host
(``cq_ring_host.svh``) reads ``RING_TAIL`` through APB, accepts only a value that the tail
held during the read, reads every record from its head to that tail out of the memory,
checks that each one was written by an answered burst and is the model's next record, and
writes ``RING_HEAD``. The records written and records dropped counters must equal the
testbench's counts at the end of each test. Every test runs the host. The full ring check
applies in the ring tests and, in the other tests, as soon as the block has issued a burst.

A soft clear is followed from the ``CTRL`` write to the fall of the clear, seen on the
sequencer's clear signal. While it runs, ``tready`` must be low, no record may leave the
record queue and no address may rise after the cycle that follows the write, and every
burst must have been answered when it ends. The model then forgets the
cleared experiment and every output that the block has not given (``soft_clear()``),
apart from the feed-forward transfer that ``ff_valid`` still presents. After each clear the
rounds committed counter must equal the commit results that the frame unit took. The host
memory drops its bursts when ``rst_n`` is asserted, as an interconnect reset with the block
would.

The reference model (``dv/model``) takes every APB write and every accepted stream beat,
and runs the sequential schedule of :doc:`decoder`. Its own test (``model_selftest``)
compares it with the NumPy model (``dv/scripts/cq_decoder.py``) on the committed stimulus
files of the shipped build.

The model lets every accepted entry enter at once while ``CTRL.enable`` is set, so it cannot
see when a round reaches the head of the round queue. A swap request in the tests
therefore waits until no first round can be queued, except in ``top_swap_at_head``. That
test holds the first round at the head with ``CTRL.enable`` cleared, so that the order of
the table check and the round's entry follows from the ports. When one write sets
``CTRL.enable`` and requests a swap, the model lets the head in before it takes the
request, because the check is still busy at the next STATUS read. Entries behind the head
race with the check, so the test keeps one entry queued. ``top_swap_at_head_backpressure``
and ``top_swap_at_head_slot`` hold the round at the head with the chain enabled, by
feed-forward backpressure and by the slot that the previous round started. The testbench
watches the window shifts to confirm that the round had not entered when the check ended,
or that it entered between the request and the end of the check. For a round that the block
holds in this way, the testbench keeps the model from letting it in
(``hold_model_entries()``) until the swap request, because the model would otherwise take
the round at once. For the same reason the model
cannot tell whether a soft clear came before a pending swap took effect. ``top_clear_swap``
reads ``STATUS.swap pending`` after each clear, checks that a shadow bank word holds the
table of that outcome, and then sets the model's active bank and pending swap to match.

The same testbench runs on the reduced build, with the RTL list ``rtl/cq_rtl_reduced.f`` in
place of ``rtl/cq_rtl.f`` on the test's line, and the
code ``dv/tests/cases/reduced.apb`` (``python3 dv/scripts/cq_codes.py --reduced``). The
model takes its window and span from ``cq_pkg`` and its phase offsets and sides from
:doc:`decoder` (Layers), and it commits both sides after phase B in both builds. On the reduced
build the latency limit of the scoreboard is still the shipped figure, so the bit-exact
checks are what bind there.

Soft rounds in the model
~~~~~~~~~~~~~~~~~~~~~~~~

The model reads the soft flag from bit 18 of the first beat and expects 13 beats for a soft
round (4 in the reduced build) and 3 for a hard one, so a round that ends early or late
against its own flag aborts its experiment as :doc:`decoder` (Ingest) describes. It takes
each bin from the low three bits of its nibble, by measurement variable, and ignores the
top bit and the reserved bits of the reduced build's bin beat. The round's flag and bins
travel with it through the round queue and the window, and an abort, a soft clear or a
reset drops them with the round.

The soft prior tables are part of both table banks. You can write and read them through the
soft prior window like the other tables, they swap with the bank, and reset clears them.
When a measurement block of a soft round that is not final is read FRESH, each variable
takes ``P = L = soft_prior[side][bin]`` from the active bank, and a later read of that block
makes no memory refresh. Data blocks, hard rounds and final rounds are decoded exactly as in
release 1.0. When you call the model from a testbench, you pass the bin beats to
``push_beat()`` like the other beats, and nothing else changes.

The model keeps the bins of a round for its whole life in the window rather than in a bin
buffer of four positions, so it does not check that the hardware still holds them at the
FRESH read. That check is the assertion on the bin buffer. A soft prior of -32 (``0x20``) is
used as written, as a class prior is. :doc:`decoder` gives -31 to 31 as the range of a prior
and does not say what a table value of -32 does. The directed soft checks of
``model_selftest`` run on the shipped build only, like the rest of that test.

Port-level mode
~~~~~~~~~~~~~~~

When you compile the testbench with ``CQ_TB_PORT_LEVEL`` defined, which
``dv/tb/cq_tb_ports.f`` does, it makes no hierarchical reference into ``cq_top`` and binds
nothing into it. The test's line then names the RTL list and ``dv/tb/cq_tb_ports.f`` only,
without ``rtl/cq_checkers.f``, so you can run the mode on any design that has the block's
ports, a synthesized netlist included. ``top_reduced_smoke_ports`` runs it on the reduced
build in every regression.

In this mode the block is checked at its ports:

* every feed-forward transfer bit for bit against the model, its latency, and the commit
  order (each transfer stands for one commit, so a round transfer takes its round off the
  accepted order and an aborted one counts an abort),
* every record bit for bit against the model, taken from the W beats of each burst as the
  burst completes, and the host's reads of the ring against the records written,
* the burst rules of the host memory that need no record inside the block: the fixed
  fields, ``wlast``, the strobes, the address against the issue pointer, the four limits,
  at most four bursts in flight, no gap inside a burst and ``bready``,
* ``RING_TAIL`` as the host reads it, against the tails that the answers gave,
* the registers, the counters, the largest slot time, ``irq`` and the outputs in reset, as
  in the full mode, and the port handshake assertions of ``cq_tb_port_checker``, which the
  testbench instantiates beside the block.

The following checks need a net inside the block, so the mode leaves them out:

* the commit results against the model and the residual invariant, because the commit
  port is internal. The commits still show in the transfers and the round records,
* the records that the block holds but has not issued, so a burst that stops short of a
  round's end is not caught, and a ring settings write with records owed may be taken or
  refused,
* the per-cycle comparison of the block's tail, which the host's ``RING_TAIL`` reads stand
  in for,
* the cover points of ``cq_cover.sv`` and the bound checkers.

A test that relies on one of the following fails at once in this mode with a message that
names what it cannot see: the window shift count (``swap_at_head``, ``flush_stop``,
``boundary_costs``, ``clear_swap``), the soft clear's end, an error response on the record
bus, the independent results of the ``stim`` tests, and every ring test. The mode runs
``smoke``, ``continuous``, ``zero``, ``first_round``, ``shared_columns``,
``back_to_back``, ``errors``, ``swap``, ``reset``, ``soft_mixed`` and ``soft_errors``.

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
written, dropped and error counts, ``idle`` and ``dma_seq_busy``. The tail must follow an
OKAY response within three cycles and the counts within four, and a burst that the rules
allow must not wait more than 16 cycles with the bus free. A host process reads the ring up
to the tail and compares every record with the one the model expects there.

Bound checker modules (``rtl/checkers``) hold the concurrent assertions on every handshake,
queue, the scoreboard and the barriers, and they are on in every test.

Tests
-----

Every test runs on a fixed seed and ends with ``TEST PASSED`` or ``TEST FAILED``.
``make test`` runs the list in ``dv/tests.list``. The ring tests redraw the bus
backpressure every few thousand cycles, with ``awready`` and ``wready`` low in up to half
of the cycles and answers delayed by up to 300 cycles, and hold ``ff_ready`` low in half
of the cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``model_selftest``
     - committed stimulus files on the largest, phenomenological and small codes, the
       soft files ``largest_soft``, ``largest_mixed`` and ``meas_shift_soft``, and
       directed soft rounds on a code with one measurement circulant a side (Z shifted by 3):
       bins that do and do not flip a variable, with and without an event, the same round
       sent hard, a block first read through H1 by the next round, a soft final round, queued soft rounds across a soft clear, a swap of the
       soft table, and soft and hard rounds of the wrong length
     - model against the NumPy model, round by round, and the directed soft rounds against
       faults and residuals worked out by hand
   * - ``store``, ``store_reduced``
     - shipped and reduced builds: random reads and write-backs from four processor ports, overlapping drains, shifts,
       captures, folds and read blocks
     - every read value and capture against the store model
   * - ``window_proc``
     - single layers, layers that share columns, every block state, every dead-edge rule,
       saturation, a layer finish held by the fold hold while the next layer reads, random holds
       on memory-2 and memory-3 tables, a random table at the largest size
     - bank contents and messages after each phase against a layer model
   * - ``result_dma``
     - bursts cut by every 4 KiB offset, the ring end and 0 to 3 free records, results
       ending inside a burst, rings of 4 to 2^20 records, the head written as the tail moves,
       a full ring, SLVERR and DECERR on the first, second and last of four bursts in flight,
       the error cleared with responses owed, in and after the cycle of another failure, a
       late failure during the restart wait, ``awready`` held until W beats arrive, soft
       clears with bursts in flight, with an address waiting for ``awready`` and with the
       error set, reset in mid-burst, during a
       soft clear and in the error state, ring restarts while idle, in the error state and
       in the cycle a record is taken, then random failures, error clears and soft clears
       under traffic
     - every burst, beat and record read by the host against the DMA model, the tail, counts,
       ``idle`` and ``dma_seq_busy``, exact drop counts and tail after each error
   * - ``result_dma_error_race``
     - a failing response one to six cycles after an OKAY response frees a place in flight,
       with four bursts of records waiting in the buffer
     - a burst whose address rises in the cycle after the failure counts among the bursts
       in flight: its records are dropped once and its answer leaves the tail after the
       first burst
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
   * - ``top_random_01`` to ``top_random_20``
     - 40 rounds on each of 20 random legal codes at the largest limits (48 circulants a
       side, nonzero H2), drawn by ``dv/scripts/cq_codes.py --random``, the odd ones with
       shuffled issue orders
     - bit-exact outputs, and every slot time at most 320 cycles
   * - ``top_mixed_swaps_a``, ``top_mixed_swaps_b``, ``top_mixed_swaps_backlog``
     - the eight codes of ``dv/scripts/cq_codes.py --mixed-rows`` (1 to 5 block rows, rows of
       1 to 10 entries, rows with and without measurement entries), four to a test. Each code
       runs two experiments of 1 to 6 rounds, and the second ends back to back into a swap to
       the next code, twice round the list. The backlog test queues every round at the input
       with 50 % feed-forward backpressure
     - bit-exact outputs across every swap, and every swap accepted and applied
   * - ``top_soft_mix``, ``top_reduced_soft_mix``
     - random experiments on the largest and the reduced code with half of the rounds flagged
       soft (random bins, reserved nibble bits included), half of the short and long error
       rounds flagged soft with a length that is wrong for a soft round, then a swap to a new
       random soft prior table and an experiment of soft rounds only
     - bit-exact outputs, abort transfers and error records against the model
   * - ``top_slot_accepted``
     - 60 rounds on the table of ``dv/scripts/cq_codes.py --slot-accepted``, the slowest
       table found that the table check accepts, at the nominal rate and then with a backlog
     - bit-exact outputs, and the largest slot time at most the table's slot-time bound
       (320 cycles)
   * - ``top_slot_m3_accepted``
     - as ``top_slot_accepted`` on the memory-3 table ``slot_m3_accepted.apb``
     - bit-exact outputs, and the largest slot time at most 320 cycles
   * - ``top_slot_refused``, ``top_slot_worst``
     - a swap request, between experiments on the largest code, to the table of
       ``--slot-refused`` (bound 321 cycles) or ``--worst`` (bound 336 cycles)
     - the swap refused with ``ERR_STATUS.table refused``, neither ``STATUS.swap pending``
       nor ``STATUS.table check busy`` set after the outcome, the model refusing as well, and
       bit-exact outputs of the later experiments on the active table
   * - ``top_slot_m3_refused``
     - a swap request to the memory-3 table ``slot_m3_refused.apb`` (bound 321 cycles)
     - the swap refused as for ``top_slot_refused``
   * - ``top_slot_review_layers``, ``top_slot_review_shared``
     - the two tables of the design review (``--review-layers``: coupling 0 only, a layer of
       one entry two after a layer of three; ``--review-shared``: consecutive rows that share
       every word), requested right after reset, then random experiments at the nominal
       rate and with a backlog
     - the outcome of the check as the model's slot-time bound gives it (the first accepted
       at a bound of 257 cycles, the second refused at 326), the largest slot time within
       the bound and 320 cycles, and bit-exact outputs with every checker on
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
   * - ``top_stim_soft``, ``top_stim_mixed``, ``top_stim_meas_shift``
     - the soft stimulus files: every round soft, hard and soft mixed within and across
       experiments, and the code with measurement shifts
     - the same, on soft rounds
   * - ``top_backlog``
     - rounds sent as fast as they are accepted, feed-forward held half the time
     - bit-exact outputs with a round waiting at every barrier
   * - ``top_queue_full``
     - 300 rounds sent as fast as they are accepted with ``CTRL.enable`` toggled, 30 % input
       errors and 30 % soft rounds with a drawn soft prior table, so the round queue fills,
       aborts included
     - bit-exact outputs, abort transfers and records against the model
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
   * - ``top_ring_wrap``
     - rings of 4, 32 and 256 records, each placed so that it crosses a 4 KiB boundary,
       two wraps each, a host that writes ``RING_HEAD`` in the cycles that the tail moves,
       ring settings out of range and while bursts are in flight, and ``RING_SIZE``
       written back to back while the first record after an idle ring arrives
     - every ring record, bursts split at the boundary, both writes take effect,
       ``pslverr`` and ``STATUS.ring idle``, a record taken in the cycle of a settings
       write placed first in the new ring
   * - ``top_ring_full``
     - a ring of 4 records and a host that takes one record every 4,000 cycles, then a fast
       host, then a soft clear with the ring full and the chain stopped
     - no unread record overwritten, the chain stops and resumes, no round lost, the held
       records dropped by the clear
   * - ``top_ring_errors``
     - SLVERR and DECERR on the first, second and last of four bursts in flight, the error
       cleared while later answers are owed, a failed group whose fourth address is not yet
       accepted, and clears that complete in the cycle of a failing answer or one cycle
       after it
     - ``ERR_STATUS``, ``IRQ_STATUS`` and ``irq``, the frozen tail, the records dropped
       counter, no record exposed unwritten, no address before the failed group has
       answered, the restart at ``RING_TAIL``
   * - ``top_ring_clear``
     - soft clear with W beats and answers owed, with a stalled feed-forward transfer,
       while the window flushes, with a response error set, while a failed group still owes
       answers and with a round partly received
     - ``STATUS.clear busy``, ``tready`` low and no new address during the clear, the stalled
       transfer kept, no output of the cleared experiment, a beat and an APB access in the
       first cycle after the clear, bit-exact next experiment
   * - ``top_ring_clear_after_commit``
     - soft clears 0 to 24 cycles after the frame unit takes a commit, while the window
       flushes
     - the rounds committed counter against the results that the frame unit took
   * - ``top_review_clear_offered``, ``top_reduced_review_clear_offered``,
       ``top_m3_review_clear_offered``
     - with ``ff_ready`` held low, an experiment of three rounds followed by experiments
       whose first round is short, so that the first abort marker is offered by the commit
       unit while the frame unit forms the final round's flips. A first pass measures how
       long the marker waits, then the ``CTRL.soft_clear`` write is made 0 to 8 cycles into
       that wait, once per offset, on ``largest``, ``reduced`` and ``largest_m3``
     - the clear starts while the marker is still offered, the frame unit takes no result
       during the clear and none is offered after the flush, the presented transfer kept, a
       beat and a counter read in the first cycle after the clear, the rounds committed and
       experiments aborted counters without the withdrawn marker, bit-exact next experiment
   * - ``top_review_clear_owed``, ``top_reduced_review_clear_owed``,
       ``top_m3_review_clear_owed``
     - the pattern of ``top_review_clear_offered`` with the ``CTRL.soft_clear`` write made 4
       cycles into the wait, six times, while the host memory holds the W beats, the write
       answers or both of the bursts in flight from the start of each pass. The holds stay
       150 cycles after the write and are then released, on ``largest``, ``reduced`` and
       ``largest_m3``
     - the clear starts while the marker is still offered and meets at least one burst that
       owes what the bus holds, ``STATUS.clear busy`` still set when the holds are released,
       no answer owed when the clear ends, then the checks of ``top_review_clear_offered``
       and the burst rules of the host memory throughout
   * - ``top_review_oldest_markers``
     - the pattern of ``top_m3_review_oldest_markers`` (Coupling memory 3 below) on the
       memory-2 table ``random_14`` at 300 events per thousand, whose last live X layer of a
       final round at position 11 has one entry behind a layer of three, as in
       ``random_m3_20``
     - bit-exact outputs with every checker on, no slot of the pattern ended by a flush shift
   * - ``top_ring_soak``
     - 400 rounds with input errors, 1.5 % failing answers cleared by software at random,
       soft clears with the window full, new rings of 4 to 128 records, host speeds from
       100 to 3,000 cycles
     - every ring record, ``ERR_STATUS.DMA response error``, counters
   * - ``top_ring_reset``
     - ``rst_n`` with W beats owed and answers outstanding, once during a soft clear
     - port behaviour in reset, no W beat after it without an address, bit-exact outputs
       after the new bring-up
   * - ``top_ring_flush_latency``
     - final rounds with idle input, ``awready`` and ``wready`` high half the time
     - use case 2: the end record's write answer at most 12 x 320 cycles after the final
       round entered the window
   * - ``top_ring_flush_latency_slow_bus``
     - as ``top_ring_flush_latency``, with write answers delayed by up to 150 cycles
     - the same bound, which this bus meets with 4 cycles to spare (3,836 cycles worst)
   * - ``top_swap_at_head``, ``top_reduced_swap_at_head``
     - a first round held at the head of the round queue with ``CTRL.enable`` cleared and
       a swap request whose check ends before the round may enter, then a held first round
       let in by a write just before the swap request, and one let in by the write that
       requests the swap
     - no shift while held, the first swap bound to the held round and the others to the
       next first round, the round seen entering while the check is busy, bit-exact outputs
       with the right table
   * - ``top_swap_at_head_backpressure``
     - ``ff_ready`` held low until the chain stops behind an experiment of 8 rounds, then a
       first round queued at the head and a swap request whose check ends while the round is
       still held, then the same hold released in the cycle after the swap request
     - no shift while held, the first swap bound to the held round, the second round seen
       entering while the check is busy and the swap bound to the next first round,
       bit-exact outputs with the right table
   * - ``top_swap_at_head_slot``
     - an experiment of 6 rounds queued at once on an empty window with a first round behind
       it, which waits at the head while the final round's slot runs. The swap is requested
       at the start of that slot, and again 40 cycles before its measured end
     - no shift before the check ends in the first case, the round seen entering while the
       check is busy in the second, the swaps bound to the held round and to the next first
       round, bit-exact outputs with the right table
   * - ``top_boundary_costs``
     - first rounds after the flush has stopped, at the nominal rate after a final round,
       at eight points of flush slots 1 to 6, and back-to-back experiments sent as fast as
       they are accepted, with no bus or feed-forward backpressure
     - the boundary costs of :doc:`decoder`, from the last beat to the round's shift at
       ``seq_store_shift``: no more than a later round's path with the chain idle after the
       flush has stopped, that path plus the largest slot time counter otherwise, and no
       longer entry gap at the boundary than inside the experiments
   * - ``top_clear_swap``
     - a swap that takes effect while ``CTRL.enable`` holds a first round at the head, then a
       soft clear, and soft clear pulses bisected around the cycle in which a pending swap
       takes effect for a first round that waits for the window to empty
     - ``STATUS.swap pending`` and a shadow bank word after each clear, one of the two
       outcomes of :doc:`interface` (Where requests meet) at each pulse, the outcomes split
       at one cycle with the clear winning in the swap cycle, bit-exact next experiments
   * - ``top_flush_stop``, ``top_reduced_flush_stop``
     - idle input for 50 flush intervals after a final round and after an abort
     - one shift after the last commit, which takes the committed entry out of the window,
       then none, and the next experiment bit-exact
   * - ``top_reduced_smoke``, ``top_reduced_back_to_back``, ``top_reduced_errors``,
       ``top_reduced_continuous``
     - the reduced build with its own code, 20 % event rate: two experiments, back-to-back
       experiments and idle input, every input error, 400 random rounds with errors
     - bit-exact outputs, invariants, abort transfers and error records
   * - ``top_reduced_smoke_ports``
     - ``top_reduced_smoke`` in the port-level mode, with no checker and no reference into
       the block
     - bit-exact feed-forward transfers and ring records, registers and counters
   * - ``top_reduced_backlog``
     - 300 rounds on the reduced build queued back to back, with feed-forward backpressure
       up to 50 %
     - bit-exact outputs, and every phase within the reduced processor latencies that the
       chain proofs assume
   * - ``top_reduced_zero``, ``top_reduced_first_round``, ``top_reduced_shared_columns``,
       ``top_reduced_swap``, ``top_reduced_reset``, ``top_reduced_ring_clear``,
       ``top_reduced_clear_swap``
     - the shipped tests of the same names on the reduced build. Its rows are full, so
       ``top_reduced_swap`` has no table over the side limit. The two clear tests check the
       reduced build's clear bound in simulation.
     - as for the shipped build
   * - ``top_soft_continuous``
     - 200 soft rounds on the largest code, both sides, bins uniform, feed-forward held in up to
       half of the cycles, ``awready`` and ``wready`` high half the time and answers delayed
       by up to 300 cycles, with the full ring check
     - bit-exact outputs and ring records, invariants, and against the targets of use case 1:
       acceptance within 480 cycles of the first beat, flips at most 12 x 480 + 320 cycles after
       the 13th beat, and a largest slot time of at most 320 cycles
   * - ``top_soft_continuous_errors``, ``top_soft_backlog``
     - 60 % and 70 % soft rounds, random input errors, mostly low bins and a drawn soft prior
       table, and a backlog with feed-forward held half the time
     - bit-exact outputs, abort handling among soft rounds, a round waiting at every barrier
   * - ``top_soft_mixed``
     - hard and soft rounds alternating inside experiments, all-soft and all-hard experiments
       back to back and after idle gaps, one-round soft experiments, soft first and soft final
       rounds, a soft final round with idle input, then a mixed backlog, spare nibble bits set
     - bit-exact outputs, latency of the soft final round with idle input
   * - ``top_soft_zero``
     - all-zero outcomes in soft rounds with random bins and a soft prior table of positive
       values
     - bit-exact outputs, no fault, residual or flip
   * - ``top_soft_swap``
     - soft rounds across swaps to a table that differs only in its soft priors, a swap
       requested in mid-experiment and one after an aborted soft experiment, a soft window
       write while a swap is pending, then a table that changes the priors and the shifts
     - bit-exact outputs with the right soft prior table, ``pslverr`` on the pending write,
       spare bits and words of the soft prior window reading 0
   * - ``top_soft_meas_shift``
     - 120 soft rounds on the largest code with the shifts of its measurement entries moved
       by 5, readout bins placed on the variable that each measurement flips
     - bit-exact outputs and invariants, so the bins follow the variable, not the check
   * - ``top_soft_errors``
     - soft rounds of 12 and 3 beats, a soft round of 14 beats, a hard-flagged round of 13
       beats, gaps on soft and hard rounds in soft experiments, soft first rounds before a
       final, short and long soft first rounds, malformed soft rounds outside an experiment,
       then random errors among mixed rounds
     - abort transfers and error records with the right cause, error bits and ``irq``,
       nothing of an aborted experiment committed later, no hang (cycle watchdog)
   * - ``top_soft_clear_reset``
     - a soft clear, and then ``rst_n``, after beat 1, 3, 8 and 12 of a soft round
     - the clear and the reset as in ``top_ring_clear`` and ``top_reset``, a beat and an APB
       access in the first cycle after each, bit-exact soft experiments afterwards
   * - ``top_soft_random_01`` to ``top_soft_random_20``
     - 30 rounds, 70 % of them soft, on each of the 20 random codes, with a drawn soft prior
       table
     - bit-exact outputs, and every slot time at most 320 cycles
   * - ``top_soft_reduced_smoke``, ``top_soft_reduced_mixed``, ``top_soft_reduced_errors``,
       ``top_soft_reduced_continuous``, ``top_soft_reduced_zero``,
       ``top_soft_reduced_clear_reset``
     - the soft tests on the reduced build, where a soft round is four beats (the errors are
       rounds of 3 and 5 beats and a hard-flagged round of 4)
     - as for the shipped build
   * - ``top_soft_reduced_smoke_ports``, ``top_soft_reduced_mixed_ports``,
       ``top_soft_reduced_errors_ports``
     - the reduced soft tests in the port-level mode
     - bit-exact feed-forward transfers and ring records, registers and counters

Tests whose lines name the same file lists and top share one build in the simulator. The
first of them builds it, and the others start once the build is stored, or once that test
has ended. Each test still runs in its own folder with its own log and verdict, and when the
shared build fails, every test of the set fails.

``make test-long`` runs the continuous test for 20,000 rounds (``dv/tests_long.list``),
with the full ring check, ``awready`` and ``wready`` high half the time and answers delayed
by up to 300 cycles, once with hard rounds (``top_continuous_long``) and once with soft
rounds and readout bins (``top_soft_continuous_long``), and a third time on ``largest_m3``
with a quarter of the rounds soft (``top_m3_continuous_long``). They are the only runs of use
case 1 at full length, with a time-out of 1,800 seconds (``LONG_TIMEOUT``), and CI names
their target first so that they start at once. Each builds on its own, because in a run
that shared one build ``top_post_continuous_long`` took 450 s, against 326 s and 368 s in two runs built apart.
``make accuracy`` runs use case 3 of the requirements and its soft counterpart on the
NumPy models (Accuracy below).

Coupling memory 3
~~~~~~~~~~~~~~~~~

The memory-3 tests run the same testbench on the memory-3 reference codes of
``dv/scripts/cq_codes.py``: ``largest_m3`` at the largest limits with H2 and H3, ``row_h3``
with data rows of one H0 and seven H3 entries, ``h3_meas`` with measurement entries in H3
only, ``reduced_m3`` for the reduced build, ``random_m3_01`` to ``random_m3_20``, and
``largest_m3_no_h0`` and ``reduced_m3_no_h0`` (``--no-h0-row``). The
scoreboard checks the residual invariant through H1 to H3, with the committed faults of the
three rounds before each round of the same experiment. Every test compares each commit,
transfer and record with the model bit for bit, with every checker bound. The last column
names the finding of :doc:`design_review` (Coupling memory 3) that a test covers.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
     - Finding
   * - ``top_m3_continuous``
     - 200 rounds on ``largest_m3``, both sides, feed-forward held in up to half of the
       cycles, ``awready`` and ``wready`` low half the time and answers delayed by up to 300
       cycles, with the full ring check. Acceptance within 480 cycles, flips within
       12 x 480 + 320 cycles of the last beat and the largest slot time within 320 cycles
     - C3
   * - ``top_m3_continuous_long`` (``make test-long``)
     - as ``top_m3_continuous`` for 20,000 rounds, a quarter of them soft with readout bins
     - C2, C3
   * - ``top_m3_nominal``
     - 120 rounds exactly 480 cycles apart without backpressure, so every walk ends long
       before the next shift
     - C2
   * - ``top_m3_backlog``
     - 150 rounds queued as fast as they are accepted, feed-forward held half the time, so a
       round waits at every barrier and the captures follow the shift
     - C2, C5
   * - ``top_m3_backlog_stall``
     - as ``top_m3_backlog`` with the feed-forward port held 9 cycles in 10
     - C2
   * - ``top_m3_short``
     - experiments of one, two, three and four rounds at the nominal rate, after idle gaps,
       arriving in flush slots 1 to 4 of the experiment before, and as a backlog, half of them
       ending on a final round without a detection event. The test also reads FEATURES and the
       STATUS bank bits
     - C1, C2
   * - ``top_m3_back_to_back``, ``top_m3_row_h3_flush``
     - back-to-back experiments at the nominal rate with jitter, first rounds arriving during
       a flush, and a final round with idle input, on ``largest_m3`` and ``row_h3``
     - C1, C2
   * - ``top_m3_boundary_costs``
     - first rounds after the flush has stopped, at the nominal rate after a final round and
       at eight points of flush slots 1 to 6, and back-to-back experiments with no idle input,
       against the boundary costs of :doc:`decoder`
     - C2
   * - ``top_m3_flush_latency``
     - final rounds with idle input and the write bus ready half the time. The end record's
       write answer within 12 x 320 cycles of the final round's entry
     - C1
   * - ``top_m3_flush_stop``
     - idle input for 50 flush intervals after a final round and after an abort
     - C2
   * - ``top_m3_errors``, ``top_m3_continuous_errors``
     - gap, short round, long round and early first round in mid-experiment, and 300 rounds
       with 30 % of the experiments broken off at a random round, which empties any of the
       positions that fold into the retiring round
     - C1, C2
   * - ``top_m3_aborts``, ``top_m3_reduced_aborts``
     - experiments of one to eleven rounds (one to three in the reduced build) broken off by a
       gap right behind a four-round experiment, at the nominal rate and as a backlog, so the
       abort empties every position between the marker and the older experiment's rounds.
       With the older final round at positions 9 to 11, processor 2 has no layer in the slots
       that capture it
     - C1
   * - ``top_m3_zero``, ``top_m3_shared_columns``
     - an all-zero stream, and rows reversed so that consecutive layers read their shared
       columns, H3 ones first, at the nominal rate and as a backlog
     - C3
   * - ``top_m3_row_h3``
     - 120 rounds on ``row_h3``, where processor 2 writes most data variables of the retiring
       round through H3
     - C1
   * - ``top_m3_h3_meas``
     - 120 soft rounds on ``h3_meas``, whose measurement blocks are first read FRESH at
       position 3, with a drawn soft prior table
     - none
   * - ``top_m3_soft_mixed``
     - 150 rounds, a quarter of them soft, with random input errors
     - C2
   * - ``top_m3_swap``
     - the ``swap`` test on ``largest_m3``: swaps after reset, back to back, while the next
       experiment waits, after an abort and in mid-experiment, and refused tables, one of them
       with two H3 entries on one column block
     - none
   * - ``top_m3_swaps``, ``top_m3_swaps_soft``
     - swaps between a memory-2 and a memory-3 bank in both directions, back to back, each
       with the next experiment queued at once so that its first round waits at the head while
       the old one flushes, every third as a backlog, and with half of the rounds soft. STATUS
       bits 5 and 6 are read while each swap is pending and after it, with
       ``cfg_core_active.memory3``, and once more after a refused memory-3 table. After an
       even number of swaps the test swaps to the memory-2 table once more, so that STATUS
       bit 6 is clear before the refused memory-3 table whatever the count
     - C1
   * - ``top_m3_review_swaps_odd``
     - as ``top_m3_swaps`` with five swaps, ending on the memory-3 bank
     - none
   * - ``top_m3_clear_sweep_a``, ``top_m3_clear_sweep_b``, ``top_m3_clear_sweep_c``,
       ``top_m3_reset_sweep_a``, ``top_m3_reset_sweep_b``, ``top_m3_reduced_clear_sweep``,
       ``top_m3_reduced_clear_sweep_b``, ``top_m3_reduced_reset_sweep``
     - ``rst_n`` asserted, or the ``CTRL.soft_clear`` write made, at every cycle from 0 to 60
       after a shift whose retiring round is captured late (the write also 61 to 100 on the
       shipped build), each followed by a beat and an APB access in the first cycle after it
       (below). The clear starts 4 cycles after its write, so the clear sweeps cut from +4
       on. The reduced build cuts after the 10th shift, and after the 11th with another seed.
       ``top_m3_reduced_clear_sweep``, ``top_m3_reduced_clear_sweep_b`` and
       ``top_m3_clear_sweep_c`` fail unless at least 1, 2 and 1 bursts rise in the cycle after
       the clear write (``+expect_clear_edge_bursts``)
     - C6
   * - ``top_m3_review_clear_early``, ``top_m3_reduced_review_clear_early``
     - the ``CTRL.soft_clear`` write made from 6 cycles before to 1 cycle after such a
       shift, so that the clear starts 2 and 1 cycles before it and at +0 to +5
     - C6
   * - ``top_m3_stim_largest``
     - the stimulus file ``largest_m3_p.stim``, also against the NumPy model's expected file
     - none
   * - ``top_m3_random_01`` to ``top_m3_random_20``
     - 40 rounds on each random memory-3 code, the odd ones with shuffled rows, with the
       largest slot time printed. The rounds come at the nominal rate only, so the barrier
       wait, the fold hold and the capture hold of the slot bound never occur
     - none
   * - ``top_m3_review_slot_random_03``, ``top_m3_review_slot_random_07``,
       ``top_m3_reduced_review_slot_bound``
     - 60 rounds on ``random_m3_03``, ``random_m3_07`` and ``reduced_m3``, the first half at
       the nominal rate and the second half as a backlog, with the largest slot time held to
       the table check's bound
     - C3
   * - ``top_m3_review_no_h0_row``, ``top_m3_reduced_review_no_h0_row``
     - the test above on ``largest_m3_no_h0`` and ``reduced_m3_no_h0``
       (``cq_codes.py --no-h0-row``), memory-3 codes whose X row 0 has no H0 entry (40 rounds
       on the shipped build). In the backlog processor 0 reads the new round's X check row
       before the retired round's late X capture and writes it back after it, twice in the
       shipped build's run and once in the reduced build's
     - Later L2
   * - ``top_m3_reduced_backlog``, ``top_m3_reduced_backlog_ports``,
       ``top_m3_reduced_continuous``
     - the reduced build on ``reduced_m3``: 300 rounds as a backlog with feed-forward held
       half the time, in the checker mode and in the port-level mode, and 300 rounds with
       errors and 30 % soft rounds
     - C4
   * - ``top_m3_review_oldest_markers``, ``top_m3_reduced_review_oldest_markers``
     - 24 experiments of one to three rounds queued as a backlog, each followed by one short
       first round fewer than the window has positions (11, or 3 in the reduced build). The
       abort markers empty every younger position when a final round reaches the oldest one,
       so processor 3 (1 in the reduced build) alone sets the end of that slot, and the next
       first round enters at that shift into the final round's slot. ``random_m3_20`` and
       ``reduced_m3`` at 300 events per thousand. The last live X layer of a final round at
       position 11 of ``random_m3_20`` has one entry behind a layer of three, so the
       write-back of the layer before delays its message row. The test fails when a flush
       shift ends a slot of the pattern
     - U4
   * - ``top_m3_review_oldest_flush``, ``top_m3_review_oldest_flush_largest``
     - an experiment of three rounds with idle input, then the first round of the next one
       sent 0 to 48 cycles, in steps of 3, into the flush slot in which the final round sits
       at position 11, on ``random_m3_20`` at 300 events per thousand and on ``largest_m3``.
       The round waits at the head and enters when the processors' barrier allows the shift,
       49 to 56 cycles after the slot's shift. The test fails when a flush shift ends that
       slot
     - U4

The sweeps queue 14 rounds of one experiment behind an empty window, so that every shift
follows its phase barrier and the captures of the retiring round come after the shift. A
first pass without a cut records the drain pulses and the last fold after the 13th shift,
the first with a valid round at position 11. Every later pass then writes
``CTRL.soft_clear`` or asserts ``rst_n`` a set number of cycles after that shift. The range
runs to at least two cycles past the last fold of the first pass, and each test takes half
of it. After a clear, the first beat of the next experiment and an APB write come in the
first cycle after ``STATUS.clear busy`` falls, and after a reset in the first cycle after the
synchronized release. The next pass fills the window again and must decode bit-exact, so a
capture, walk, hold or fold left over from the cut would show there or in the checkers.

``top_swap`` and ``top_reduced_swap`` no longer offer a table with a coupling index of 3 as
an invalid one, because the table check takes it. That variant now has two H3 entries on the
same column block.

These are the figures that the memory-3 tests printed on the shipped build. Each of these
runs passed.

.. list-table::
   :header-rows: 1

   * - Figure
     - Test
     - Result
     - Target
   * - Largest slot time, ``largest_m3``, ``row_h3`` and ``h3_meas``
     - ``top_m3_continuous_long``, ``top_m3_backlog``, ``top_m3_row_h3``, ``top_m3_h3_meas``
     - 306 cycles
     - 320 cycles
   * - Largest slot time, random codes in reference order
     - ``top_m3_random_02`` to ``top_m3_random_20``, even numbers
     - 303 to 308 cycles
     - 320 cycles
   * - Largest slot time, random codes with shuffled rows
     - ``top_m3_random_01`` to ``top_m3_random_19``, odd numbers
     - 306 to 312 cycles
     - 320 cycles
   * - Largest slot time, half of the rounds as a backlog, against the table check's bound
     - ``top_m3_review_slot_random_03``, ``top_m3_review_slot_random_07``
     - 313 cycles against a bound of 318, and 312 against 312. The nominal half alone
       measured 311 and 312 cycles
     - the bound, at most 320 cycles
   * - Round acceptance from the first beat, 20,000 rounds
     - ``top_m3_continuous_long``
     - at most 22 cycles, no round refused
     - 480 cycles
   * - Last beat to the round's flips, 20,000 rounds
     - ``top_m3_continuous_long``
     - at most 5,761 cycles, mean 5,447
     - 6,080 cycles
   * - Final round's entry to its end record's write answer, idle input
     - ``top_m3_flush_latency``
     - at most 3,704 cycles
     - 3,840 cycles
   * - Last beat of a final round to its transfer, idle input
     - ``top_m3_back_to_back``, ``top_m3_row_h3_flush``
     - 3,629 and 3,624 cycles
     - 
   * - First round during a flush slot, last beat to entry
     - ``top_m3_boundary_costs``
     - at most 199 cycles
     - 307 cycles (the path of 4 cycles and the largest slot time)
   * - Back to back with no idle input, boundary gap over the largest gap inside an
       experiment
     - ``top_m3_boundary_costs``
     - 0 cycles
     - 0 cycles
   * - Drain pulses and last fold after a backlogged shift
     - sweeps
     - +10 and +24 cycles. Of the resets at +0 to +60, 10 fall before the captures, 15 in
       the walk and 36 after it. The clears start 4 cycles after their writes, so 6 fall
       before the captures, 15 in the walk and 40 after it
     - 

Post-processor
~~~~~~~~~~~~~~

The post-processor tests load tables with ``POST_CFG`` set. ``+post_cfg=HHHHHHHH`` writes
that value into every table that a test loads, and the tests use ``0x1008_0401`` (thresholds
4, 8 and 16, enable set) unless a row below says otherwise. Most of them also override
every class prior with 31 (``+prior=1f1f1f1f``). Min-sum then flips almost nothing, so the
residual of a round is set by its detection events and ``+event_permille`` sets how often the
post-processor acts. Every test compares each commit, transfer and record with the model bit
for bit, with every checker bound and the cycle watchdog on.

Beside the model, the testbench follows the engine at the ports of ``cq_post`` (the
``cq_tb.sv`` define ``CQ_POST_INST`` and the ``cq_cover.sv`` define ``CQ_POST_SCOPE`` name
the instance). For each job it keeps the residual, the levels and the final flag, and when
the result comes it runs its own elimination (``dv/tb/cq_post_check_pkg.sv``) on the active
bank's H0 rows. The engine's solved flag and correction must equal that elimination's. A
commit must then carry a post-processed flag for every side that had a result, the unsolved
flag of that result, and a zero residual for a solved side. Every round and fault record
must carry the flags of its commit, and end and error records must carry zero there. At the
end of every test, counters 11 and 12 must equal the post-processed and unsolved sides of the
model's commits, which are 0 on a bank with the enable clear.

Two figures are measured in every test. The added latency runs from the end of the round's
last fault walk to the first cycle in which the commit unit offers that round's result, and
must be at most 64 cycles. The walk ends are not seen at the ports, so the testbench takes the
earliest cycle that the walk timing of :doc:`microarchitecture` allows. When side X had a job,
that is the cycle before the job, because a job starts in the cycle after its walk. Otherwise
it is the later of two bounds, because the X walk ends last. The first is the cycle before the
Z job plus ``BLOCK_ROWS``, since the X rows follow the Z rows. The second is the round's X
drain pulse plus ``BLOCK_ROWS + 4``, since the X capture follows that pulse. The figure can
therefore come out above the real latency but never below it. A commit that is offered only
when the commit before it is taken is not counted, because its delay comes from the frame
unit. The commit delay of a round with no post-processed side runs from the last capture
pulse to the offered result, and is kept apart for banks with the enable set and clear.

The testbench also counts two cases from internal probes: cycles in which
``commit_proc_post_hold`` marks a target (``owed_hold``), and a memory-2 Z drain pulse in the
shipped build that comes while ``correction_owed`` of side Z is set
(``z_capture_behind_correction``), so that the capture it triggers waits for the Z correction
walk. A job counts as ``both_sides`` when it starts while the other side's job runs.

``+post_share=N`` fails a test in which fewer than N % of the committed rounds were
post-processed on both sides, and ``+post_final`` fails a test in which a final round was not
post-processed. They show that the stimulus reached the case, not a property of the design.
The last column names the finding of :doc:`design_review` (Post-processor) that a test
covers.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
     - Finding
   * - ``top_post_registers``
     - ``POST_CFG`` reads 0 after reset and ``0x3F3F_3F01`` after all ones are written.
       Four swaps alternate a bank with the enable set and one with it clear and other
       thresholds. After each, ``STATUS`` bit 7 and the active bank's enable follow the
       bank, and ``POST_CFG`` reads the bank that was swapped out. ``FEATURES`` reads
       ``0x0000_0037``
     -
   * - ``top_post_directed``, ``top_post_reduced_directed``
     - on ``largest`` and ``reduced``, in this order: zero streams with the enable clear
       and set, whose commit delays must be equal (a zero residual adds no cycle), rounds
       with one event, rounds with dense events on both sides, the same on the memory-3
       code of ``+code2`` (``largest_m3`` and ``reduced_m3``), whose two captures come one cycle
       apart so that the jobs of the two sides overlap, and then a bank in which one
       block row has its H0 data entries removed, so that an event there is solved by a
       measurement variable and is left unsolved in a final round, which has no candidate.
       The test fails unless some side was solved by data variables only, solved with a
       measurement variable, examined equal levels in index order, skipped a dependent
       candidate, was unsolved, was unsolved in a final round, had no candidate, and ran
       beside a job of the other side. In the shipped build a side must also reach the
       limit of 32 candidates where all the candidates would have solved it
     -
   * - ``top_post_every_round``, ``top_post_m3_every_round``,
       ``top_post_reduced_every_round``, ``top_post_reduced_m3_every_round``
     - ``largest``, ``largest_m3``, ``reduced`` and ``reduced_m3`` with events at 30 %
       (50 % on the reduced codes, whose sides have 8 checks), so that at least 90 % of the
       rounds leave detectors on both sides. 60 rounds, the
       first half at the nominal rate and the rest as a backlog with the feed-forward port
       held. The largest slot time must be within 320 cycles and within the table check's
       bound for a bank with the post-processor on, and the added latency within 64 cycles
     - P1, P3
   * - ``top_post_short_phase_b``, ``top_post_reduced_short_phase_b``
     - ``slot_post_short`` (one block row, H0 and H2 on data block 0) and
       ``reduced_post_short`` (one H0 entry a side), whose phase B figure is below ``F``, so
       that the post-processor's term decides the slot-time bound (105 and 59 cycles). The
       largest slot time must stay within that bound, and some sides must be solved
     - table check
   * - ``top_post_late_z``, ``top_post_reduced_late_z``
     - ``small`` and ``reduced`` with the Z side's H1 entries moved to H3, so that Z has H2
       and H3 entries and no H1, at the nominal rate and then as a backlog, with the slot
       time against the bound. Events are at 3 % on ``small`` and 20 % on ``reduced``, rates
       at which some sides are solved, and the test fails unless one is
     - P5
   * - ``top_post_boundaries``
     - back-to-back experiments whose final rounds leave detectors, so that their d folds
       aim at the next experiment and must be dropped, at the nominal rate and as a
       backlog. Aborts by gaps and short rounds right behind such rounds, with jobs
       running. Four swaps alternating the enable between experiments, each experiment
       running past the window. A swap away from a bank with the enable set is requested in a
       cycle in which a job runs, and one away from a bank with it clear once rounds have
       retired. Then 60 rounds with a quarter soft and 20 % of the experiments ending in an
       input error
     -
   * - ``top_post_abort_fold``, ``top_post_m3_abort_fold``, ``top_post_reduced_abort_fold``
     - An experiment of one window of rounds, queued as a backlog, of which only the first
       round has events, broken off by an early first round, a sequence gap, a short round and
       a long round in turn. Its first round is the last to commit and owes a correction whose
       targets the marker clears. The next experiment, three rounds without events, is queued
       at once, or sent a set time after the shift that lets the marker in (for an early first
       round, after the shift that takes the first round to the oldest position): 200 and
       2,000 cycles in the shipped build, 200 and 700 in the reduced build, whose flush ends
       sooner (``+fold_delays``). Two more cases put one and two short first rounds between
       the experiments, so that the next first round takes the slot of the H2 and then the H3
       target. The banks (``+fold_banks``) have NORM 0 and no memory term, and the events
       move between side X, side Z and both, with side X in every case queued at once. ``h1``
       and ``h23`` have block 0 in H0 and H1, or in H0, H2 and H3, of row 0. ``h1_heavy`` and
       ``h23_heavy`` have H0 entries on blocks 0 to 3 (0 and 1 in the reduced build) of every
       row and H1, or H2 and H3, entries on the last of them, at random shifts, and the events
       of the three last variables of the last block. The last two blocks take a prior under
       the first threshold, so the job examines most of their variables before it is
       solved, and the shifts are drawn until the testbench's elimination gives a correction
       with every wanted part. ``top_post_abort_fold``
       runs ``h1`` and ``h1_heavy``, ``top_post_m3_abort_fold`` runs ``h23_heavy`` (a
       memory-3 bank), and the reduced test runs all four. Each case fails unless the model
       solved the round on every side with events with a correction that reaches the younger
       rounds through each of those couplings
     -
   * - ``top_post_fold_random``, ``top_post_reduced_fold_random``
     - Random experiments on ``largest`` and ``largest_m3`` (``reduced`` and ``reduced_m3``
       in the reduced build), with a swap to the other bank each time the flush runs out
       before the next experiment. Both banks have NORM 0 and class priors drawn from 1 to 31,
       so min-sum commits no fault and every residual goes to the post-processor. The events
       of side X, side Z or both come from zero to two faults a round through H0 to H3, with
       random events at ``+event_permille`` on top. A final round takes its faults on data
       variables with H0 and later entries, and half of the experiments that end on one have
       no events before it. Most experiments have one window of rounds or up to three more,
       so that an abort meets a committed round of its own experiment. They end by a final
       round, a sequence gap, a short or long round, an early first round (at times after a
       pause with the correction due), a short or long first round, or a soft clear or
       ``rst_n`` made a drawn time after the commit of a round whose correction has an H1 to
       H3 part, or a few cycles after the owed bit rises. The next experiment is queued at
       once, sent 0 to 200 cycles after 0 to ``WINDOW - 1`` flush shifts, or sent once the
       flush has run out, which must take exactly ``WINDOW`` empty rounds. ``+experiments``
       sets the count (120 on the shipped build and 400 on the reduced build). For each
       correction with an H1 to H3 part whose round is the last that its experiment commits,
       the log counts the abort cause or the final round, the parts, the sides, the bank and
       the arrival of the next experiment, and it counts every cut as made while a correction
       was owed (before or after the shift that retires its round) or after it folded. The
       test fails unless an abort meets every cause, part, side, bank and arrival, a final
       round meets both banks and every arrival, a soft clear and a reset each meet an owed
       correction, and a final round is followed back to back. A side that commits a fault
       without a correction fails it as well
     -
   * - ``top_post_m3_clear_sweep``, ``top_post_reduced_m3_clear_sweep``
     - a soft clear at every cycle from +30 (+10 in the reduced build) after a backlogged
       shift to two cycles past the last fold after it, which includes the d walk. Each
       clear is followed by a beat and an APB access in the first cycle after it
     -
   * - ``top_post_m3_reset_sweep``
     - ``rst_n`` every 6 cycles over the same span, through the job and the d walk, each
       followed by a beat and an APB write in the first cycle after the release
     -
   * - ``top_post_m3_flush_latency``
     - the end record's write response after a final round with idle input within
       12 x 320 cycles of the final round's entry, on ``largest_m3`` with fault records on,
       ``awready`` and ``wready`` high half the time, and every final round post-processed
     - P2
   * - ``top_post_boundary_costs``
     - the boundary costs of ``top_boundary_costs`` with the post-processor acting on most
       rounds
     -
   * - ``top_post_random_01`` to ``top_post_random_10``, ``top_post_m3_random_11`` to
       ``top_post_m3_random_20``
     - 40 rounds each on ``random_01`` to ``random_10`` and ``random_m3_11`` to
       ``random_m3_20``, with events at 20 % and the codes' own priors
     -
   * - ``top_post_continuous_long`` (``make test-long``)
     - 20,000 rounds on ``largest_m3`` with the post-processor on, events at 15 %, a quarter
       of the rounds soft, ``awready`` and ``wready`` low up to half the time and answers
       delayed by up to 300 cycles, with the full ring check. Acceptance within 480 cycles,
       flips within 12 x 480 + 320 cycles and every record read back and matched, with at
       least 10 % of the rounds post-processed on both sides
     - P1

NumPy models
------------

``dv/scripts/cq_decoder.py`` runs the schedule of :doc:`decoder` in two modes. The
fixed-point mode repeats the integer arithmetic of the block and writes the expected files
that ``model_selftest`` and the ``stim`` tests compare with. The floating-point mode has no
quantization or saturation and takes exact log-likelihood ratios as priors. Both modes take
the soft rule of :doc:`decoder` (Soft rounds). In a soft round that is not final, a
measurement variable takes its bin's prior at the block's FRESH read, which is the 6-bit
soft prior table in the fixed-point mode and the bin's exact log-likelihood ratio in the
floating-point mode, and its block takes no memory refresh. Data variables and hard rounds
are decoded as before, and the expected files of the hard stimulus files are unchanged.

Stimulus files
~~~~~~~~~~~~~~

A stimulus file (``.stim``) holds one round a line. Lines that start with ``#`` are
comments. A hard round has the first five columns below and a soft round all seven, so the
number of columns gives the round's soft flag (bit 18 of its first beat).

.. list-table::
   :header-rows: 1

   * - Column
     - Format
   * - ``seq``
     - 4 hexadecimal digits
   * - ``first``, ``final``
     - 0 or 1
   * - ``x_syndrome``, ``z_syndrome``
     - 20 hexadecimal digits, check ``i`` at bit ``i``
   * - ``x_bins``, ``z_bins`` (soft rounds only)
     - 80 hexadecimal digits, the side's 320-bit bin payload with nibble ``i`` at bits
       ``4i + 3 : 4i``, so the last digit is nibble 0

Nibble ``i`` of ``x_bins`` is nibble ``i`` of the round's bin payload and belongs to X
measurement variable ``i``. Nibble ``i`` of ``z_bins`` is nibble ``80 + i``. The columns hold
the nibbles exactly as the stream carries them, reserved top bit included. A comment
``# code NAME,`` names the code, and a comment ``# experiment N flips x XXXX z ZZZZ`` after
an experiment's last round gives its true flips. The expected file (``.exp``) of a stimulus
file holds one committed round a line, with the columns that ``cq_decoder.py`` lists.

The soft files come from ``python3 dv/scripts/cq_errors.py --soft``, and each has its
fixed-point expected file ``<name>_fixed.exp`` in ``dv/tests/cases``. All are drawn at
p = 0.01 with the readout noise below.

.. list-table::
   :header-rows: 1

   * - File
     - Code
     - Experiments
   * - ``largest_soft.stim``
     - ``largest``
     - three of 16 rounds, every round soft
   * - ``largest_mixed.stim``
     - ``largest``
     - eight of 16, 16, 8, 5, 1, 12, 3 and 1 rounds, from sequence number 0xFFF0: random
       hard and soft rounds, all hard, alternating, all soft, one soft round that is first
       and final, random, a soft final round after a hard first round, and one hard round.
       The reserved top bit of every nibble is drawn at random.
   * - ``meas_shift_soft.stim``
     - ``meas_shift``
     - three of 16 rounds, the first two all soft and the third mixed

The code ``meas_shift`` (``python3 dv/scripts/cq_codes.py --meas-shift``) is the largest
code with every measurement circulant shifted, by the same amount in H0 and H1 of its block
row: 3, 8, 13, 2 and 7 on side X and 5, 12, 3, 10 and 1 on side Z. The generator checks
with galois that H_X H_Z^T is zero and that the code sits at the largest limits. A fault on
lane ``v`` of the measurement block of block row ``b``, whose shift is ``s``, then flips
check ``b * 16 + (v - s) mod 16``. When the NumPy model takes each bin from the nibble of
that check instead of the variable's own, 36 of the 48 committed rounds of
``meas_shift_soft.stim`` change, so the file tells the two placements apart. The ``.apb``
files of the reference codes end with the soft prior window writes of the design rate,
p = 0.003.

Soft readout model
~~~~~~~~~~~~~~~~~~

``dv/scripts/cq_errors.py`` draws soft experiments with Gaussian readout noise. Every
measurement reads as its true outcome (+1 or -1) plus noise of deviation sigma. The hard
outcome is the sign of the reading, and a wrong sign is the measurement fault. Sigma is set
so that a sign is wrong with probability p, the data fault rate. With ``Q`` the upper tail
of the unit normal, ``Q(1 / sigma) = p``, which gives sigma = 0.3639 at p = 0.003 and
0.4151 at p = 0.008. Data faults and the final round, which has no measurement fault,
are drawn as in the hard model. Bin ``n`` holds the readings whose magnitude lies from
``n / 8`` up to ``(n + 1) / 8``, and bin 7 every magnitude from 7/8 up, so bin 0 is the least
reliable.

The exact log-likelihood ratio of bin ``[a, b)`` compares a correct sign with a wrong one,
given the bin::

    LLR = ln( (Q((a - 1) / sigma) - Q((b - 1) / sigma)) / (Q((a + 1) / sigma) - Q((b + 1) / sigma)) )

The 6-bit table is ``round(1.5 * LLR)`` limited to 1..31, the scale of the class priors,
and software writes it into the soft prior window of both sides.

.. list-table::
   :header-rows: 1

   * - Bin
     - Magnitude
     - LLR, p = 0.003
     - Table, p = 0.003
     - LLR, p = 0.008
     - Table, p = 0.008
   * - 0
     - 0 to 0.125
     - 0.93
     - 1
     - 0.72
     - 1
   * - 1
     - 0.125 to 0.25
     - 2.80
     - 4
     - 2.16
     - 3
   * - 2
     - 0.25 to 0.375
     - 4.67
     - 7
     - 3.60
     - 5
   * - 3
     - 0.375 to 0.5
     - 6.54
     - 10
     - 5.04
     - 8
   * - 4
     - 0.5 to 0.625
     - 8.41
     - 13
     - 6.48
     - 10
   * - 5
     - 0.625 to 0.75
     - 10.28
     - 15
     - 7.92
     - 12
   * - 6
     - 0.75 to 0.875
     - 12.15
     - 18
     - 9.36
     - 14
   * - 7
     - 0.875 and above
     - 15.41
     - 23
     - 12.19
     - 18

For comparison, the hard class prior is 9 at p = 0.003 (LLR 5.81) and 7 at p = 0.008
(LLR 4.82).

Accuracy
~~~~~~~~

``make accuracy`` (``dv/scripts/cq_accuracy.py``) decodes the code ``largest`` on samples
of 2,000 experiments of 16 rounds drawn with seed 2024, and an experiment fails when any
observable of its final frame differs from the true flips. It makes three comparisons:

.. list-table::
   :header-rows: 1

   * - Comparison
     - Rate
     - Sample
     - Target
   * - fixed-point against floating-point failure rate, hard rounds
     - 0.003
     - phenomenological faults
     - at most 1.25, with the floating-point model failing 1 % to 10 %
   * - fixed-point against floating-point failure rate, soft rounds
     - 0.008
     - readout noise, every round soft
     - at most 1.25, with the floating-point model failing 1 % to 10 %
   * - fixed-point soft against fixed-point hard decoding
     - 0.003
     - readout noise, the same experiments decoded with and without their bins
     - soft fails less often

The soft ratio runs at its own rate because at p = 0.003 the floating-point soft model fails
too rarely for a ratio to mean much. A scan of 400 experiments
(``cq_accuracy.py --scan-soft``) gave floating-point soft failure rates of 0.50 % at 0.003,
0.75 % at 0.004, 1.25 % at 0.005, 1.75 % at 0.006, 3.0 % at 0.008 and 4.5 % at 0.01, and
0.008 was taken as the rate nearest the middle of the range on a log scale. For the soft
comparisons the fixed-point model loads the class priors and the soft prior table of the
sample's rate, as software would for that error rate.

Two runs on a shared machine gave these results and took 442 s and 483 s. CI does not run
``make accuracy``.

.. list-table::
   :header-rows: 1

   * - Comparison
     - Failed experiments of 2,000
     - Result
   * - fixed-point against floating-point, hard, p = 0.003
     - 67 against 65 (3.35 % against 3.25 %)
     - ratio 1.031, met
   * - fixed-point against floating-point, soft, p = 0.008
     - 82 against 67 (4.10 % against 3.35 %)
     - ratio 1.224, met
   * - fixed-point soft against fixed-point hard, p = 0.003
     - 14 against 72 (0.70 % against 3.60 %)
     - soft lower, met

The soft ratio meets its limit by a small margin, and its two 95 % intervals (3.27 % to
5.06 % and 2.61 % to 4.24 %) overlap widely.

Formal proofs
-------------

``make formal`` proves the chain's ordering, its abort handling, the isolation of
experiments, the flush bound and the soft clear's bound and emptying on the reduced build
with SymbiYosys, and with the processors, the store's states and the commit unit kept,
that processor reads stay with valid rounds of one experiment and that no read passes a
pending write-back. :doc:`formal` gives the proof models, their assumptions, the results
and the write and capture rules that are checked only to a bounded depth or in
simulation. The same properties run in every top-level test through
``cq_chain_props_checker`` and ``cq_boundary_props_checker``. The tasks run in parallel,
longest first, and each has a limit of processor time, so that a loaded machine or one with
few cores does not make a proof fail.

Cover points
------------

The cover points are cover properties in ``dv/tb/cq_cover.sv``, which is bound into
``cq_top`` and watches its ports, the nets between its units and a few names inside the
sequencer and the store. ``make coverage`` fails when any point of this table has no hit in
the merged data of the passing tests, or when the cover module holds a point that the table
does not name. The result DMA points watch only the AXI4 master and the APB writes, so that
they hold for any implementation that follows :doc:`interface`.

``make coverage`` also measures line and branch coverage of ``rtl/*.sv``, the bound
checkers apart, over the tests of the coverage list below, run under Verilator. Each
distinct file list and top is built once, and its tests run from that binary. The builds
start in the order of their first tests in the list, and the tests of a finished build in the
order of the list and ahead of the builds still waiting, so that the longest test follows the
build of the shipped testbench at once. The target
fails below 90 % of lines or of branches in total, when a listed test fails or is not in
``dv/tests.list``, or when a report is missing or cannot be read. Lines that no legal input can reach may be excluded in
``dv/coverage/exclusions.tsv``, each with its reason, and the summary
(``build/coverage/summary.txt``) lists the exclusions, the figures of every file and the
lines that were not reached.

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
     - ``top_ring_full``, ``top_ring_wrap``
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
     - ``top_ring_wrap``, ``top_ring_full``
   * - ``cov_dma_page_split``
     - a burst shorter than four records ends on a 4 KiB boundary that is not the ring end
     - ``top_ring_wrap`` and most continuous tests
   * - ``cov_dma_error_response``
     - a write response other than OKAY
     - ``top_ring_errors``
   * - ``cov_dma_restart``
     - a burst address after a response error and the clearing write of
       ``ERR_STATUS.DMA response error``
     - ``top_ring_errors``
   * - ``cov_soft_clear_mid_burst``
     - a write of ``CTRL.soft_clear`` while a burst's W beats are in progress
     - ``top_ring_clear``
   * - ``cov_soft_round``
     - a soft round enters the chain
     - ``top_soft_continuous`` and every soft test
   * - ``cov_soft_final``
     - a soft final round enters the chain
     - ``top_soft_mixed``
   * - ``cov_mixed_experiment``
     - a round enters the chain whose soft flag differs from that of the round before it in
       the same experiment
     - ``top_soft_mixed``
   * - ``cov_mixed_boundary``
     - a first round enters the chain whose soft flag differs from that of the last round of
       the experiment before it
     - ``top_soft_mixed``
   * - ``cov_soft_bin_0``
     - bin 0 is taken on the stream, in a nibble of a soft round's bin beats that belongs to
       a measurement variable
     - ``top_soft_continuous``, ``top_soft_mixed``
   * - ``cov_soft_bin_1``
     - bin 1, as ``cov_soft_bin_0``
     - ``top_soft_continuous``, ``top_soft_mixed``
   * - ``cov_soft_bin_2``
     - bin 2, as ``cov_soft_bin_0``
     - ``top_soft_continuous``, ``top_soft_mixed``
   * - ``cov_soft_bin_3``
     - bin 3, as ``cov_soft_bin_0``
     - ``top_soft_continuous``, ``top_soft_mixed``
   * - ``cov_soft_bin_4``
     - bin 4, as ``cov_soft_bin_0``
     - ``top_soft_continuous``, ``top_soft_mixed``
   * - ``cov_soft_bin_5``
     - bin 5, as ``cov_soft_bin_0``
     - ``top_soft_continuous``, ``top_soft_mixed``
   * - ``cov_soft_bin_6``
     - bin 6, as ``cov_soft_bin_0``
     - ``top_soft_continuous``, ``top_soft_mixed``
   * - ``cov_soft_bin_7``
     - bin 7, as ``cov_soft_bin_0``
     - ``top_soft_continuous``, ``top_soft_mixed``
   * - ``cov_soft_abort_short``
     - a soft-flagged round takes ``tlast`` before its last beat
     - ``top_soft_errors``
   * - ``cov_soft_abort_long``
     - a soft-flagged round's last beat is taken without ``tlast``
     - ``top_soft_errors``
   * - ``cov_soft_abort_gap``
     - the first beat of a soft-flagged round without the first flag breaks the sequence of
       an open experiment, as the stream's own rounds give it
     - ``top_soft_errors``
   * - ``cov_hard_long_as_soft``
     - a hard-flagged round takes ``tlast`` on the beat where a soft round would end
     - ``top_soft_errors``
   * - ``cov_m3_late_captures``
     - both drain pulses come in one cycle with a memory-3 bank active, so both sides are
       captured after the phase B drains of the two oldest processors
     - ``top_m3_continuous`` and every memory-3 test
   * - ``cov_m3_fold_hold_layer``
     - a processor reads a check row of a check round that ``commit_proc_fold_hold`` marks,
       so that layer's finish waits for the owed fold
     - ``top_m3_backlog``
   * - ``cov_m3_fold_position_8``
     - the commit walk folds H3 into the round at position 8 (element 2 of
       ``commit_store_fold``)
     - ``top_m3_continuous`` and every memory-3 test
   * - ``cov_m3_bin_position_3``
     - processor 0 reads a FRESH measurement block of a soft round at position 3 and finds its
       bins, with the position followed from the shifts at ``seq_store_shift``
     - ``top_m3_h3_meas``
   * - ``cov_m3_swap_to_memory3``
     - a swap sets ``cfg_core_active.memory3``, which moves the captures to the late points
     - ``top_m3_swaps``
   * - ``cov_m3_swap_to_memory2``
     - a swap clears ``cfg_core_active.memory3``, which restores the release 1.0 capture points
     - ``top_m3_swaps``
   * - ``cov_post_solved``
     - the engine returns a solved side
     - ``top_post_directed``
   * - ``cov_post_solved_measurement``
     - a solved side's correction holds a measurement variable
     - ``top_post_directed``
   * - ``cov_post_unsolved``
     - the engine returns an unsolved side
     - ``top_post_directed``
   * - ``cov_post_unsolved_final``
     - a side of a final round is left unsolved
     - ``top_post_directed``
   * - ``cov_post_dependent``
     - an examined candidate reduces to zero and is skipped, by the testbench's elimination
       of the job
     - ``top_post_directed``
   * - ``cov_post_tie``
     - two consecutive examined candidates have the same level, so the index orders them
     - ``top_post_directed``
   * - ``cov_post_mixed_levels``
     - the examined candidates have more than one level
     - ``top_post_every_round``
   * - ``cov_post_limit``
     - a side has more than 32 candidates and is unsolved after the 32nd
     - ``top_post_directed``
   * - ``cov_post_limit_changes``
     - as ``cov_post_limit``, where the candidates past the 32nd would have solved it
     - ``top_post_directed``
   * - ``cov_post_both_sides``
     - both sides of the engine are busy in the same cycle
     - ``top_post_directed``, ``top_post_every_round``
   * - ``cov_post_owed_hold``
     - a processor reads a check row of a check round that ``commit_proc_post_hold`` marks,
       so that layer's finish waits for the correction
     - ``top_post_reduced_every_round``, ``top_post_reduced_late_z``
   * - ``cov_post_z_capture_behind_correction``
     - in the shipped build with a memory-2 bank, the Z drain pulse of a round comes while
       ``correction_owed`` of side Z is set, so its Z capture waits for the Z correction walk
     - ``top_post_directed``

Coverage list
-------------

``make coverage`` runs the tests of ``dv/coverage/coverage.list`` rather than the whole
regression, to keep CI short. Each listed test is also a line of ``dv/tests.list``, so it
runs in ``make test`` as well. The list was picked from the coverage data of 79 tests: every
reduced-build, port-level and unit test, and the 35 shipped-build tests that the cover point
table names or that exercise the slot check, the ring, the swaps and the memory-3 codes. It
is the cheapest set found whose merged data reaches every line, branch and cover point that
any of the 79 reached. Most of it runs on the reduced build, whose tests are short, and it
holds a shipped-build test only for what the reduced tests do not reach. Each test below
reaches something that no other listed test reaches.

.. list-table::
   :header-rows: 1

   * - Test
     - What it adds to the list
   * - ``top_ring_wrap``
     - ``cov_dma_ring_wrap``, which only this test and ``top_ring_full`` hit
   * - ``top_m3_swaps``
     - ``cov_m3_swap_to_memory2`` and two register read branches
   * - ``top_m3_h3_meas``
     - ``cov_m3_bin_position_3``
   * - ``top_slot_review_shared``
     - the slot check of shipped-size tables with shared columns, ``cov_one_round_experiment``
       and ``cov_stream_backpressure``
   * - ``top_reduced_ring_clear``
     - the soft clear of the result DMA and the sequencer with bursts in flight
   * - ``top_soft_reduced_errors``
     - the soft abort cover points and the ingest's aborts of long rounds and early first
       beats
   * - ``top_reduced_review_clear_offered``
     - a clear while the commit unit and the frame unit offer a result
   * - ``top_reduced_swap``
     - a table swap branch of the configuration tables
   * - ``top_reduced_zero``
     - ``cov_zero_stream``
   * - ``top_reduced_smoke_ports``
     - a register read that only the port-level mode makes
   * - ``store_reduced``
     - the second arm of the read address guard in both RAM wrappers
   * - ``window_proc``
     - one branch of the processor's read stage that none of the other 78 tests reached
   * - ``post``
     - the post-processor engine's lines, its flushes and resets during jobs
   * - ``top_post_directed``
     - the post-processor's cover points of the shipped build, among them the candidate
       limit and the limit that changes the result
   * - ``top_post_reduced_directed``
     - the reduced build's post-processor cases, jobs of both sides at once among them
   * - ``top_post_reduced_every_round``
     - ``cov_post_owed_hold``
   * - ``top_post_random_01``
     - ``cov_post_z_capture_behind_correction``, which needs the shipped build's memory-2
       Z capture

The first twelve were picked before the post-processor, when they reached 2,975 of 2,982
lines, 1,509 of 1,519 branches and all 42 cover points, the same figures as the whole
regression. With the five post-processor tests the list reaches 3,328 of 3,345 lines
(99.5 %), 1,706 of 1,720 branches (99.2 %) and all 54 cover points (``make coverage``). The
whole regression was not measured under coverage with the post-processor in the block. When you add a cover point, or RTL that the listed tests do not reach,
add a test that reaches it to the list. ``make coverage COVERAGE_LIST=dv/tests.list`` runs
every test of the regression instead.

Sign-off of the netlists
------------------------

``make pnr`` ends with two steps that run outside CI. ``make equiv`` proves the routed
netlist of each laid-out design (the reduced build and ``cq_window_proc``) equal to its RTL
in the equivalence checker, guided by the stages of its own synthesis run. Only a proof that
finishes passes, and a run that stops undecided or on its time budget fails. The shipped
build (``make pnr PNR_DESIGN=full``) is too large for one run, so its units are kept apart
through synthesis and layout and each module of its routed netlist is proved against its own
RTL module, with the units below it as black boxes and the bin queue macros compared at
their pins. The run fails when a module fails or is not reached. ``make gate``
runs ``top_reduced_smoke_ports`` in the port-level mode on the synthesized netlist of the
reduced build, with the kit's cell models and every flop starting unknown. The checker
``dv/gate/cq_gate_reset_checker.sv`` asserts that ``s_axis_tready``, ``apb_pready``,
``apb_pslverr``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``ff_valid`` and
``irq`` are known from the second clock edge after ``rst_n`` rises, when the reset
synchronizer has released the core. The step passes only when the test passes and the
checker has reported the outputs known. A flop without its reset, planted in a copy of the
netlist, made the checker fail the test.

Mutants
-------

Thirty one-line faults are drawn once from the RTL by ``dv/scripts/draw_mutants.py`` and
kept in ``dv/mutants/mutants.tsv`` with the test that must catch each. Later rows are added
to them. M46 to M53 are drawn with ``--since`` from the lines of the soft-readout logic only,
and M56 to M63 from the lines of the coupling memory 3 logic, once per unit (commit unit,
sequencer, store and processor), half of each set in control logic. M64 is written by hand.
It removes the hold of the retired Z bank of a memory-3 bank until its Z capture, as M45 did
for the X bank. M71 is written by hand too. It removes the issue barrier's wait for the
message rows of the check round at position 11 (Microarchitecture, Hazards), which no draw
took and which no output of the older tests showed. M90, also written by hand, forces the H1
correction live bit (Microarchitecture document, Post-processor), and
``dv/mutants/mutants.tsv`` gives its reason. Coupling memory 3 rewrote the
lines of M05 and M45, so both left the table
and M54 and M55 were drawn in the commit unit in their place. The rows are deliberate
test bugs, applied only to copies of the RTL. ``make mutants`` runs every row in CI, and
``make mutants-ci`` runs only the rows of the units that have their own testbench. Its
``MUTANT_UNITS`` also takes row ids (``make mutants-ci MUTANT_UNITS="M54 M55"``), and the
copies go under the build folder given to make. Each
mutant is run against its own test with a wall-clock limit of four times that test's
baseline run, and at least 120 seconds. The baseline tests share their builds as in
``make test``, and the floor of 120 seconds leaves room for the build of each mutant's copy.
Mutants run in parallel, up to ``JOBS`` at a time or as many as make's ``-j`` allows. The
rows with an equivalence proof start first, because the proof follows the test, and then
those of the longest tests. A test failure or the testbench's cycle watchdog
kills a mutant. A copy that does not build or runs past the wall-clock limit is not run,
and the run then fails. A row names its file and the old text of its line but no line
number, so that an edit elsewhere in the file cannot make it stale. Before any mutant runs,
the runner checks that the text of every row occurs exactly once in its file and fails the
run otherwise, and ``dv/scripts/run_mutants.sh --check`` makes only this check. The runner
reports the line number at which it found each row's text. A row whose line has gone from
the RTL or is no longer unique leaves the table, and a later draw adds a row in its place, in
the class that has fewer rows. Survivors that cannot change any output are proved
equivalent with a proof file beside the table (``dv/mutants/<id>.eqy``), which the runner
repeats on every run.

The rows added for coupling memory 3 were run on the committed memory-3 RTL. No row
already in the table sits on a line that coupling memory 3 changed, so only the new rows ran.
When the round queue's pointer control moved into ``cq_fifo_ctrl.sv``, the lines of M08,
M09 and M48 went, and when the registered-read wrapper's flop branch was built from
``cq_ram_1r1w.sv``, the lines of M52 and M53 went. M65 to M69 were drawn in their place, again
half in control logic. M66 survived ``top_continuous``, whose round queue never fills, and then
``top_backlog`` as well. M69's line later moved with the slot arithmetic of the commit unit
and its walk into ``cq_pkg.sv``, and its row follows the line there. M70 was drawn while
M69 was out of the table and stays. The later merge of the processor's queues onto
``cq_fifo_ctrl.sv``, of the write-back rank and the saturation into ``cq_pkg.sv`` and of the
flop array size check removed the line of no row, so no row left the table and none was
drawn. The rows of the processor, M65, M66 and M69 were run again on the merged RTL with
the same results, and the proofs of M30 and M61 now read ``cq_fifo_ctrl.sv`` as well.

.. list-table::
   :header-rows: 1
   :widths: 8 22 20 16 34

   * - Row
     - Line
     - Test
     - Result
     - Failed check
   * - M54
     - commit, walk done flag
     - ``top_continuous``
     - killed
     - commit checker (fold hold)
   * - M55
     - commit, H3 target of the hold
     - ``top_continuous``
     - killed
     - chain property checker, ``a_fold_hold_live``
   * - M56
     - commit, residual
     - ``top_continuous``
     - killed
     - residual invariant, model
   * - M57
     - commit walk, last row
     - ``top_continuous``
     - killed
     - residual invariant, model
   * - M58
     - sequencer, swap rule
     - ``top_m3_swaps``
     - killed
     - sequencer and table checkers
   * - M59
     - store, fold flag
     - ``store``
     - survived, proved equivalent
     - ``dv/mutants/M59.eqy``
   * - M60
     - store, fold mask
     - ``store``
     - killed
     - store testbench
   * - M61
     - processor, soft prior of processors 1 to 3
     - ``window_proc``
     - survived, proved equivalent
     - ``dv/mutants/M61.eqy``
   * - M62
     - processor, finish launch
     - ``window_proc``
     - killed
     - window processor checker
   * - M63
     - processor, finish from the third stage
     - ``window_proc``
     - killed
     - window processor checker
   * - M64
     - commit, retired Z bank hold
     - ``top_m3_backlog``
     - killed
     - commit and chain property checkers (``a_retired_blocked`` of the latter)
   * - M65
     - queue pointer control, pop
     - ``top_continuous``
     - killed
     -
   * - M66
     - queue pointer control, free count
     - ``top_backlog``
     - killed
     - FIFO checker (``a_free_agrees`` on the round queue)
   * - M67
     - ingest, detection events
     - ``top_errors``
     - killed
     -
   * - M68
     - ingest, soft round length
     - ``top_soft_mix``
     - killed
     -
   * - M69
     - package, window slot arithmetic of the commit unit and its walk
     - ``top_continuous``
     - killed
     -
   * - M70
     - commit, newest round's fold targets
     - ``top_continuous``
     - killed
     - commit and chain property checkers
   * - M71
     - processor, issue barrier at the oldest position, written by hand
     - ``top_m3_reduced_review_oldest_markers``
     - killed
     - boundary property checker, ``a_row_write_isolated``. The shipped tests
       ``top_m3_review_oldest_markers``, ``top_review_oldest_markers`` and
       ``top_m3_review_oldest_flush`` also fail on it, with commits, feed-forward transfers
       and records that differ from the model
   * - M90
     - commit, H1 correction live bit, written by hand
     - ``top_post_reduced_abort_fold``
     - killed
     - commit checker (``a_post_hold_valid``, ``a_fold_from_walk``, ``a_fold_in_time``),
       chain and boundary property checkers (``a_fold_isolated``). The next experiment's
       first round also leaves the feed-forward port with X flips and frame 1 where the model
       gives 0

M61 drives the soft prior word of the processors other than processor 0, which only a FRESH
read of a soft measurement block uses, and only processor 0 makes such reads. Those
processors are built without soft priors and now take their FRESH channel term from the
prior alone, so the word reaches no output, and ``dv/mutants/M61.eqy`` proves the mutant
equal to the unmutated read stages of such a processor. M66 makes the round queue's free
count too large, which only lets ``tready`` stay high a little longer once the queue holds
more than 12 entries. It survived ``top_continuous``, ``top_backlog``, ``top_ring_full`` and
``top_enable_toggle``. The FIFO checker now asserts that every FIFO's free count equals its
depth less its level, and the ingest checker takes the stream's room rule from the level, so
``top_backlog`` kills it. M64, like M45 before it, is caught only
by checkers. The new round's first write into the reused Z bank still lands after the Z
capture in ``top_m3_backlog``, so no output differs from the model.

The post-processor added M72 to M89, drawn with ``--since`` on the lines that are new since
release 1.0 in the engine, the commit unit and its walk, the store, the sequencer, the
processor, the tables, the registers and the frame unit. The draw's ``--feature post`` option
takes only those files and gives every row outside the engine a top-level test that enables
the post-processor, because the store and processor testbenches tie the level and hold ports
off. Its ``--skip-commits`` option leaves out the lines of refactorings that landed beside the
feature. The rows were drawn once per unit, nine in control logic and nine in datapath, and
the tables gave no candidate line. They were run with
``make mutants-ci JOBS=4 MUTANT_UNITS="M72 ... M89"`` on the merged RTL, where 13 were killed
and 5 survived.

.. list-table::
   :header-rows: 1
   :widths: 10 45 25 20

   * - Row
     - Line
     - Test
     - Result
   * - M72
     - engine basis, pick present
     - ``post``
     - killed
   * - M73
     - engine basis, column hit
     - ``post``
     - killed
   * - M74
     - engine, level fetch
     - ``post``
     - killed
   * - M75
     - engine, word fetch
     - ``post``
     - killed
   * - M76
     - engine, head block match
     - ``post``
     - killed
   * - M77
     - engine, default decode entry
     - ``post``
     - survived, then left the table when its line was rewritten
   * - M78
     - engine, correction reset at a start
     - ``post``
     - killed
   * - M79
     - commit, residual default
     - ``top_post_every_round``
     - killed
   * - M80
     - commit, correction applied to the faults
     - ``top_post_every_round``
     - killed
   * - M81
     - commit, pending job
     - ``top_post_every_round``
     - killed
   * - M82
     - commit, correction walk flag
     - ``top_post_every_round``
     - killed
   * - M83
     - commit walk, target latch
     - ``top_post_every_round``
     - killed after the first run
   * - M84
     - sequencer, phase A processors of a release
     - ``top_post_m3_every_round``
     - killed
   * - M85
     - sequencer, correction release
     - ``top_post_m3_every_round``
     - killed
   * - M86
     - frame unit, flag counters
     - ``top_post_every_round``
     - killed
   * - M87
     - registers, memory-3 bit of FEATURES
     - ``top_post_registers``
     - survived, proved equivalent (``dv/mutants/M87.eqy``)
   * - M88
     - registers, upper STATUS bits
     - ``top_post_registers``
     - killed after the first run
   * - M89
     - store, level of a FRESH block
     - ``top_post_every_round``
     - killed after the first run

M87 compares COUPLING with COUPLING_MEM2 by ``>=`` in place of ``>``, and both builds set
COUPLING to 3, so ``dv/mutants/M87.eqy`` proves it equal to the unmutated register block. The
same proof file fails on the M88 mutant, as it should. Three of the other four survivors are
now killed:

* M83 latches the walk's fold target slots in every cycle without a correction start. The
  Microarchitecture document (Post-processor) states that the walk latches them only at a
  fault-walk or correction-walk start, and the commit checker's
  ``a_walk_targets_held`` asserts that they change only in the cycle after such a start. The
  head descriptor moves on once its walks are done, so the mutant changes them between walks
  and the assertion fails in ``top_post_every_round``.
* M88 sets STATUS bit 8. ``top_post_registers`` now compares every STATUS bit that the model
  knows with the model, after reset and after each swap, which includes the reserved bits 31
  to 8, and fails on the mutant.
* M89 gives the variables of a FRESH block level 3 in place of 0. The store checker's
  ``a_fresh_level_zero`` asserts the documented rule that a FRESH block captures level 0, and
  ``a_level_of_posterior`` that any other block captures ``post_level`` of its posterior with
  the active thresholds. The first fails on the mutant in ``top_post_every_round``.

These assertions restate rules of the Microarchitecture document, so they catch a design that
breaks the rule even where no output differs. No test has shown an output that differs from
the model for M83 or M89. A FRESH block is not expected to hold a candidate at a capture, but
that argument has not been proved.

M77 put an all-ones entry on a decode position that takes no list entry. The position's
taken flag is clear and gates the block match, so the entry could not reach the correction.
An eqy proof of the engine with the SAT strategy at depth 1 has about 6,500 partitions and
did not finish within the runner's limit of 30 minutes, with or without the basis as a black
box. The correction decode was then rewritten as an indexed read of the list padded to whole
groups, which removed M77's line, so the row left the table under its rule. The replacement
draw took the width cast of the decode's block compare, whose mutant can only survive, and it
was not added, so no replacement stands for M77 (table header of ``dv/mutants/mutants.tsv``).

Not covered yet
---------------

Removing the hold of the retired X bank until its capture (mutant M45 of release 1.0) or of
the retired Z bank (M64) fails tests only through the commit checker and the capture rules
of ``cq_boundary_props_checker``. In none of them does an output differ from the model,
because the new round's first write-back still lands after the capture, so a test in which
that write-back lands first is still missing. The soft tests check the decoded outputs of soft
rounds against the model, which reads the same bins, so a bin that the block and the model
place on the same wrong variable would pass. The stimulus-file tests (``top_stim_soft``,
``top_stim_mixed`` and ``top_stim_meas_shift``) compare every commit with the NumPy model as
well, which places the bins on its own.

The dropped count takes a record that leaves the frame unit in the cycle that an
``ERR_STATUS`` write clears the response error as dropped. The end record's answer in
``top_ring_flush_latency`` is timed with answers delayed by at most 24 cycles, and
``top_ring_flush_latency_slow_bus`` with answers delayed by up to 150 cycles, which meets the
bound by 4 cycles. A bus slower than :doc:`interface` allows (Write bursts) misses it. The top-level tests
have not produced a burst issued in the cycle after a failing answer. The tests of a swap
request that meets a held first round need the model's round queue held until the request,
because the model cannot tell when such a round enters. The reduced build has no comparison with the NumPy
model, which knows only the shipped sizes, so the NumPy model has no soft file for the reduced
build either. The soft abort cover points follow the rounds at the stream port by their own
flags and lengths, so they show the stimulus, and the aborts that follow are checked by the
scoreboard, not by a cover point. When a bound assertion fails, the testbench still
prints its own verdict, and only the simulator's exit status marks the failure, which the
test runner reads. The chain proofs of :doc:`formal` cut the processors and the store, and
the processor proofs leave the write-back and capture rules to a bounded run and to
simulation, so what they leave out is listed there.

The memory-3 tests see the late captures through the decoded results and the checkers only.
The model runs the sequential schedule and has no capture timing, so a capture that missed a
write-back shows only where that write-back changes a sign. The sweeps cut one shift of each
pass, on ``largest_m3`` and, in the reduced build, on ``reduced_m3``
(``top_m3_reduced_clear_sweep``, ``top_m3_reduced_clear_sweep_b``,
``top_m3_reduced_reset_sweep``). The
cover point of a held layer watches the check-row reads of a layer on a marked check round,
not the finish itself, which no net of ``cq_top`` shows. ``top_m3_h3_meas`` draws uniform
bins, because the readout draw places a measurement error through H0, which that code does
not have.

The post-processor cover points classify a result by the testbench's own elimination of its
job, so they show what the engine was given, not how it ordered its steps inside. No cover
point watches the d-owed hold of a layer's finish, or a memory-2 Z capture that comes right
after d's Z walk in the shipped build, because no net of ``cq_top`` that the testbench
reads shows either. ``top_post_every_round`` and ``top_post_late_z`` run the backlog in which
both happen, and their results are checked against the model. The engine's own result limit
is not checked apart, so the job-to-result figure is held to 64 cycles only, like the added
latency.

With their committed seeds, ``top_post_fold_random`` and ``top_post_reduced_fold_random``
meet owed corrections with soft clears only before the shift that retires the correction's
round. Every clear that came after such a shift found the owed bits (``correction_owed``)
clear at its flush, so no soft clear has yet dropped the correction of a retired round. A
reset takes effect at once, and the resets of both tests meet owed corrections before and
after that shift. The tests tell these cases apart by the owed bits, which are inside the
block, and they do not count whether a clear met a job or a correction walk in progress.
