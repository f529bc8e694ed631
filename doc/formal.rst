Formal proofs
=============

The chain's ordering, its handling of aborts, the isolation of experiments, the flush and
the soft clear are proven with SymbiYosys on the reduced build (``rtl/cq_rtl_reduced.f``:
two processors, a span of two rounds, circulants of 4 and a window of 4 positions). The
active bank is left free to be a memory-2 or a memory-3 bank, so every proof covers the late
captures of a memory-3 bank and its folds through H3 as well as memory-2 banks. The
properties live in the bound checker ``cq_chain_props_checker``. In simulation it is bound
into ``cq_top`` with every other checker, so every top-level test runs them as concurrent
assertions on the build that it tests. For the proofs the same file is read with the macro ``FORMAL``, which gives
each property in the form that the proof front end accepts (an immediate assertion of one
expression) over the same tracking registers.

The post-processor ``cq_post`` sits inside the commit unit. The proofs cut the engine and
keep the commit side of its path: the jobs, the result flags, the correction walk, the
correction-owed bits and hold, and the sequencer's release. The enable of the active
bank's ``POST_CFG`` is assumed off in the ``safety`` and flush tasks and is free in the
``clear``, ``post_path`` and processor tasks (`Post-processor settings`_).

A second set of proofs keeps the window processors, the store's block states and
scoreboard, and the commit unit, and proves that the processors' reads stay with valid
rounds of one experiment, that every write-back follows its own read and that no read
passes a pending write-back. Its properties live
in the bound checker ``cq_boundary_props_checker`` and follow the same pattern (see
`Processor and store proofs`_).

Running the proofs
------------------

``make formal`` runs ``dv/formal/run_formal.sh``. It starts the five tasks of
``dv/formal/chain.sby``, the task of ``dv/formal/ingest.sby`` and the three of
``dv/formal/proc.sby`` side by side, longest first, up to ``JOBS`` at a time or as many as
make's ``-j`` allows, each in ``build/formal/<task>/``. Each task may use 540 s of processor
time (``FORMAL_TIMEOUT``). A process of the task that reaches the limit is stopped, and a task
whose processes used that much in all ends as ``TIMEOUT``. The limit counts processor time
and not wall time, so that it holds alike on a loaded machine and on two cores. A wall limit
of four times as much only ends a task that hangs. The runner prints each task's result as
it ends, and writes one line per assertion to ``build/formal/summary.txt`` with its task,
engine, result, depth and the task's wall and processor time. The list of assertions comes from each task's own model, so a property
that a task drops is not reported as proven. In a task that ends undecided, an assertion
that fails the induction step reads ``UNKNOWN (induction step fails)`` and the others
``UNKNOWN (undecided)``, and ``FAIL`` is given only where the task found a failure from
reset. The target fails when a task fails, runs past
its limit, ends undecided, proves no assertion, or leaves no readable status, log or list.
A counterexample is left in the task's ``engine_0`` folder.

.. list-table::
   :header-rows: 1

   * - Task
     - Assertions
     - Engine
     - Depth
     - Wall time (processor time)
   * - ``safety``
     - every property except the flush and clear bounds, and the invariants ``h_*``,
       with the post-processor off
     - smtbmc with bitwuzla
     - unbounded, k-induction with k = 2
     - 55 s (52 s)
   * - ``flush_local``
     - the lemmas ``l_*``
     - smtbmc with bitwuzla
     - unbounded, k-induction with k = 3
     - 6 s (5 s)
   * - ``flush``
     - the flush bound and the invariants ``f_*``, with the post-processor off
     - smtbmc with bitwuzla
     - unbounded, k-induction with k = 2
     - 9 s (8 s)
   * - ``clear``
     - the clear bound and the invariants ``c_*``, with the enable free and no invariant
       assumed
     - smtbmc with bitwuzla
     - unbounded, k-induction with k = 2
     - 3 s (2 s)
   * - ``post_path``
     - the post-processor properties ``p_*``, with the enable free
     - abc bmc3
     - bounded, 40 cycles from reset
     - 90 s (89 s)
   * - ``ingest``
     - the 19 assertions of the proof form of ``cq_ingest_checker`` and the five invariants
       ``i_*``, on the ingest alone (`Ingest proof`_)
     - smtbmc with bitwuzla
     - unbounded, k-induction with k = 2
     - 3 s (2 s)
   * - ``reads``
     - ``a_read_isolated``, ``a_soft_bins_own`` and the invariants ``h_*`` of
       ``cq_formal_proc``
     - smtbmc with bitwuzla
     - unbounded, k-induction with k = 3
     - 20 s (20 s)
   * - ``scoreboard``
     - ``a_row_isolated``, ``a_finish_not_held``, ``a_read_not_pending``,
       ``a_pending_agrees``, ``a_write_after_read``, the invariants ``w_*``, and
       ``a_soft_bins_own`` with ``h_bins_formed`` once more
     - smtbmc with bitwuzla
     - unbounded, k-induction with k = 2
     - 91 s (90 s)
   * - ``writes``
     - ``a_write_isolated``, ``a_row_write_isolated``, ``a_write_after_capture``,
       ``a_z_bank_held``, and ``a_soft_bins_own`` with ``h_bins_formed`` once more
     - abc bmc3
     - bounded, 20 cycles from reset
     - 32 s (30 s)

The times are from one ``make -j2 formal`` held to two cores (``taskset -c 0,1``) on the
present RTL, which took 2 minutes 35 seconds and proved every assertion. The tasks used
298 s of processor time in all, so on two cores the target takes about half of that, and on
more cores about as long as ``scoreboard`` and ``post_path``, the longest tasks. Every chain
proof but ``post_path`` and the ``ingest``, ``reads`` and ``scoreboard`` tasks close by
k-induction. The ``writes`` and ``post_path`` tasks are bounded, and what their depths
reach is given under `What these tasks leave open`_ and `Post-processor path`_.

The proof model
---------------

The harness ``dv/formal/cq_formal_chain.sv`` instantiates ``cq_top`` of the reduced build.
It shares the instance and the reset assumption with the processor harness through
``dv/formal/cq_formal_top.svh``, and the assumptions on the head of the round queue through
the module ``dv/formal/cq_formal_stream.sv``, whose parameter ``CLEARS`` adds the soft-clear
rules of the chain proofs. The proof reads every RTL file and then replaces these units by cut points, so that each of
their outputs becomes a free input that may change in any cycle:

.. list-table::
   :header-rows: 1

   * - Unit cut
     - Outputs that the harness constrains
   * - ``cq_ingest``
     - the head of the round queue
   * - ``cq_window_proc`` (both)
     - the ``issued`` and ``drained`` pulses
   * - ``cq_cfg_tables``
     - the active bank and the pending swap
   * - ``cq_regs``
     - the control levels and the soft-clear pulse
   * - ``cq_result_dma``
     - the record ready (flush tasks only). Its busy level is left free, so the end of a
       clear is never assumed.
   * - ``cq_post``
     - the busy levels and the results (valid, solved flag and correction) of both sides
   * - ``cq_store``, ``cq_prior``
     - none

The units kept are the sequencer with its phase control, the commit unit with its walk, the
frame unit with its flip unit and queues, the reset synchronizer and the FIFOs. No property
reads a fault, a syndrome bit, a flip or a frame value, and no kept unit decides anything on
such a value. Leaving the captured signs, the syndromes and the observable rows free
therefore admits every value that the real store and tables could supply.

The harness assumes the following in every task. Each is a rule that the real unit or the
specification gives.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Assumption
     - Reason
   * - Reset is asserted in the first cycle and never again.
     - Resets in mid-traffic are left to simulation (``top_reset``).
   * - The head of the round queue stays valid and unchanged until popped or until a soft
       clear becomes active. No head is offered in reset, during a clear or in the cycle
       after it.
     - The round queue is a FIFO behind the pop, hidden during a clear and emptied by its
       flush (:doc:`microarchitecture`, Syndrome ingest). The ``ingest`` task proves the
       first rule (``assert_head_stable``) and the last two on the ingest.
   * - A first round carries the next experiment number, a later round the open experiment
       and the previous sequence number plus 1. A marker carries the open experiment or,
       with no experiment open, the next number, and a cause other than zero. After a
       clear's flush the next number may lie up to 31 higher.
     - The ingest rules of :doc:`decoder` (Ingest). A final round or a marker closes the
       experiment, and so does a clear. The ingest numbers an experiment at its first
       header beat, so the rounds that a clear drops from the queue and the staging (at
       most 19) leave a gap.
   * - Each processor gives one ``issued`` after each start pulse, never in the cycle of the
       pulse, and one ``drained`` after each ``issued``.
     - The phase protocol of the processor (:doc:`microarchitecture`, Window processor).
   * - The active bank changes only in the cycle after ``seq_cfg_swap``, a pending swap falls
       only then, and no row holds more than ``LAYER_MAX`` entries. Its ``memory3`` flag is
       set exactly when a live entry of one of its rows has coupling 3.
     - The swap rule and the table check of :doc:`interface` (Table swap), and the bank's
       memory-3 flag of :doc:`microarchitecture` (Coupling memory 3).
   * - The soft-clear pulse lasts one cycle and comes only out of reset and while no clear
       is active.
     - A write during a clear is ignored (:doc:`interface`, Reset and clear). The register
       checker asserts the pulse rule.
   * - A side's post-processor is busy and gives a result only while a job of that side is
       open. The result comes at most ``POST_RESULT_LIMIT`` cycles after the job (19 in the
       reduced build), never in a flush cycle, and a flush closes the job. An unsolved
       result carries a zero correction.
     - The engine's port contract (:doc:`microarchitecture`, Post-processor), which the
       post-processor checker asserts in simulation. The solved flag and the correction
       are otherwise free.

The flush, clear and ``post_path`` tasks assume the processors' phase latencies of the
reduced build from ``cq_pkg``, so that the bounds become bounds in cycles:

* each processor gives ``issued`` at most ``PROC_ISSUE_LIMIT`` (39) cycles after its start
  pulse, or ``PROC_ISSUE_LIMIT + POST_D_LIMIT`` (84) cycles while the active bank enables
  the post-processor, because a layer may wait for the correction folds of the round that
  left at the last shift,
* each processor gives ``drained`` at most ``PROC_DRAIN_LIMIT`` (8) cycles after its
  ``issued`` or its previous ``drained``, whichever is later.

The window processor checker asserts both limits on every phase of every test
(``a_issue_latency`` and ``a_drain_latency`` in ``cq_window_proc_checker``), on each build
with its own values and with the same allowance for the post-processor. The soft clear's
budget in :doc:`microarchitecture` (Soft clear) is built from the same two limits.

The two flush tasks add three more:

* ``CTRL.enable`` stays set and no soft clear is requested, because a clear ends the flush
  check,
* ``ff_ready`` and the record ready are always high,
* no head is offered from the entry of the tracked final round until its commit.

Post-processor settings
~~~~~~~~~~~~~~~~~~~~~~~

The active bank is cut with the tables, so its ``post`` field is free and changes only with
a swap, like the rest of the bank. The harness macro ``CQ_FORMAL_POST_OFF`` adds the
assumption that the active bank's enable is clear.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Task
     - ``POST_CFG`` enable of the active bank
   * - ``safety``, ``flush_local``, ``flush``
     - Assumed off. The invariants of these tasks describe the commit unit and its walk
       without a job or a correction walk, and k-induction does not close with the enable
       free (`What is not proven`_).
   * - ``clear``
     - Free. The task assumes no invariant, so its proof holds on either setting.
   * - ``post_path``
     - Free, and the task is bounded.
   * - ``reads``, ``scoreboard``, ``writes``
     - Free. The post-processor's hold reaches the processors as part of their fold hold.
   * - ``ingest``
     - Not in the model, which holds the ingest alone.

Properties
----------

The checker keeps its own copy of the window, updated from the pops and shifts only, with
the flags, experiment and sequence number of every position. Rounds and markers that reach
the oldest position (3 in the reduced build, 11 in the shipped one) with their valid flag
or as a marker are the results owed. They are kept in entry order with one read pointer for
the commit unit's results, one for the feed-forward port and one for the round and error
records. Each physical slot keeps the experiment and sequence number of the round that last
entered it. At every shift the checker also notes the round that leaves the oldest position,
with its live fold targets and the captures made of it so far, and it counts the phase starts
since the shift and the drains that each processor owes, both now and at the shift.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Rule
   * - ``a_commit_order``
     - Every result that the frame unit takes is the oldest one owed, with its experiment,
       sequence number, final flag and kind (round or marker).
   * - ``a_ff_order``
     - Every feed-forward transfer is the oldest one owed to the port, with the same fields
       and the aborted flag for a marker. No transfer appears without a result owed, so none
       is repeated.
   * - ``a_record_order``
     - Every round or error record is the oldest owed to the record queue, with its type,
       experiment, sequence number, aborted flag and cause.
   * - ``a_end_record``
     - An end record follows the round record of a final round and names that round.
   * - ``a_pending_bounded``
     - No more results are owed to the port than it has credits (4).
   * - ``a_window_flags``
     - The valid, first, final and marker flags and the slot of every position, as the
       processors see them, equal those of the checker's window.
   * - ``a_window_isolated``
     - Two valid positions with no first flag from the newer up to the older belong to one
       experiment, so no live edge joins two experiments.
   * - ``a_abort_cleared``
     - In the cycle after a marker enters, no position from 1 on holds a valid round of its
       experiment.
   * - ``a_fold_isolated``
     - Element k - 1 of every fold (H1 to H3) lands in the slot k younger than the committing
       round, and that slot holds the round of the same experiment with the sequence number
       k higher. A correction fold may also come from the round committed last (in
       simulation only, because the proofs that assert this rule assume the enable off).
   * - ``a_fold_hold_live``
     - While a side's ``commit_proc_fold_hold`` is set, it names exactly the live fold
       targets of the round that left the oldest position at the last shift (targets through
       H3 only with a memory-3 bank).
   * - ``a_fold_owed_covers``
     - From the cycle after the first phase start of a slot, every fold of the round that left
       at the shift lands while its target is held. No layer of the slot can finish before
       that cycle, so no layer takes a syndrome that a fold still changes. Every correction
       fold lands while the post-processor's hold (``commit_proc_post_hold``) covers its
       target (in simulation only, as above).
   * - ``a_fold_owed_bound``
     - A set hold clears at most ``2 * (BLOCK_ROWS + 4)`` cycles after the capture of its
       side, 12 in the reduced build and 18 in the shipped one.
   * - ``a_capture_drained``
     - A capture of the round at the oldest position comes only after every processor whose
       span reaches that position with the bank's coupling memory has drained the phase in
       which it works the captured side. A capture after the round has left comes only after
       every drain owed at that shift. A round that left earlier has its drains in, because
       a processor drains in order and a shift waits for the phase A drains of its slot.
   * - ``a_retired_blocked``
     - From the first phase start after the shift until a side's capture, the commit unit
       tells the store to refuse reads of that side's bank of the round that left.
   * - ``a_syn_isolated``
     - The residual is copied from the slot of the committing round while that slot still
       holds it.
   * - ``a_capture_isolated``
     - The Z and X captures read the bank of the committing round, Z first.
   * - ``a_empty_behind_end``
     - An empty round enters only while a flush runs (after a final round or a marker) and
       the window holds a valid round or a marker.
   * - ``a_flush_bound``
     - A final round that enters with idle input is committed (the frame unit takes its
       result) within ``WINDOW * 320`` cycles of its entry, 1,280 in the reduced build and
       3,840 in the shipped one.
   * - ``a_clear_bound``
     - A soft clear reaches its flush at most ``CLEAR_FLUSH_LIMIT`` cycles after its
       request, 101 in the reduced build and 442 in the shipped one.
   * - ``a_clear_empties``
     - In the cycle after the flush no window position is occupied, the commit unit's
       queue is empty and its engine idle, and the frame unit is idle with empty record
       and tag queues and a feed-forward queue that holds only the transfer kept at the
       flush, if any.
   * - ``a_clear_no_stale``
     - From the flush on, the frame unit takes a result only while more rounds and markers
       have entered since the flush than it has taken results. A round or error record is
       pushed only while more results have been taken than such records pushed, and a
       feed-forward transfer is made only while the results taken and the kept transfer
       outnumber the transfers made. The counts stop, and the check with them, once 15
       entries have followed the flush.

The checker holds one more property, ``a_edge_isolated``, which runs in simulation only
because the proofs cut the processors. Every read that a processor issues must join a check
round and a variable round of one experiment, with the variable round at most three rounds
older.

The memory-3 properties of this table were seen to fail in simulation with a fault planted in
a copy of the RTL or with a mutant of :doc:`verification` (Mutants):

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Fault
     - Run
     - Failed assertion
   * - A memory-3 capture waits for the last processor's phase B drain alone
     - ``top_m3_reduced_backlog``
     - ``a_capture_drained``
   * - The commit unit holds the H3 target whatever the bank kind (M55)
     - ``top_continuous``
     - ``a_fold_hold_live``
   * - The retired Z bank of a memory-3 bank is not held until its capture (M64)
     - ``top_m3_backlog``
     - ``a_retired_blocked``
   * - The fold-owed bit clears at the capture instead of the end of the walk
     - ``top_m3_backlog``
     - ``a_fold_owed_covers``
   * - The fold-owed bit is set at a shift whatever the state of the walk
     - ``top_m3_backlog`` with ``+ff_stall=90``
     - ``a_fold_owed_bound``

The last fault passes every test of ``dv/tests.list`` that was tried on it (``top_m3_backlog``,
``top_m3_continuous``, ``top_m3_flush_latency`` and the reduced memory-3 tests). It needs a
walk that ends just before the shift while the frame unit holds its result, which the heavier
feed-forward stall gives. The ``safety`` task fails on it in the induction step.

Together the first five give the rule that every accepted round commits exactly once and in
order unless its experiment is aborted. An aborted experiment's rounds still in the window
are cleared (``a_abort_cleared``, ``a_window_flags``), and its marker's error record and
transfer follow its last committed round in the same order (``a_record_order``,
``a_ff_order``). The properties compare identities only, so the same checker runs unchanged
on the shipped build in simulation.

``a_clear_empties`` and ``a_clear_no_stale`` together say that no round that entered
before a clear commits after it. The round queue is cut in the chain model, so its own
emptiness is proven on the ingest alone (`Ingest proof`_).

The flush bound ends at the commit. The feed-forward transfer and the end record of that
round follow it through the frame unit, in the order that ``a_ff_order`` and
``a_end_record`` prove, but their own delay is not bounded by a proof. In simulation the
bound is checked only while nothing else enters and the outputs are not held back, since
either lengthens the flush. A round that enters, a held ``ff_valid``, a held record,
``CTRL.enable`` cleared or a soft-clear request ends the check for that round.

The clear bound rests on the processors' latencies. The phases that run on after the
request are the only wait. Under the assumed limits they end at most 49 cycles after the
request (``issued`` 39 cycles after a start in the request cycle, ``drained`` 8 cycles
later, and two cycles to the flush), well inside the 101 that the proof asserts. With the
post-processor on, the issue may take 84 cycles and the phases end at most 94 cycles after
the request, inside the 146 (``CLEAR_FLUSH_LIMIT + POST_D_LIMIT``) that the checker allows
for such a bank.

Post-processor path
~~~~~~~~~~~~~~~~~~~

The ``post_path`` task adds three properties of the harness. The concurrent forms of the
last two are ``a_post_owed_bound`` and ``a_correction_after_phase_a`` of
``cq_commit_checker``, which run in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - ``p_job_idle``
     - The commit unit starts a job only on a side whose previous job has given its result
       or been flushed. This implies the engine's condition for taking a job (not busy),
       which the post-processor checker asserts in simulation.
   * - ``p_owed_bound``
     - While a side's correction-owed bit and its release are both set, the bit has been set
       for at most ``POST_D_LIMIT - 2`` cycles (43 in the reduced build) or the release for
       at most ``POST_D_WALK_CYCLES + 1`` (9). The bit is set from the shift that retires a
       round with a live correction target until the side's job finds no correction or its
       correction walk ends.
   * - ``p_correction_after_phase_a``
     - A correction fold of the round that left at the last shift lands in a round whose
       rows a processor reads in phase A only after that processor has issued its phase A
       of the present slot.

The assumption on the engine lets every job end solved or unsolved with any correction, at
any time within its limit. The task is bounded because the invariants that an induction
would need are not written (`What is not proven`_), and its depth is what ends within the
time limit on a loaded machine. With the checker's fold and capture properties added, the
same model did not pass cycle 28 within the limit, so they are not in the task. Runs of
the model that asserted that no job starts, that no correction fold lands, and that no
fold to which ``p_correction_after_phase_a`` applies lands, which are not part of
``make formal``, failed first in cycles 28, 34 and 34. The depth therefore reaches the
first round's job, its result and the first rows of its correction walk, and no second
post-processed round, so ``p_correction_after_phase_a`` is tested in the last six cycles
only. ``p_owed_bound`` cannot fail within 40 cycles, because the
first owed bit is set after cycle 28 and its bound is 43 cycles, so it is in effect
checked in simulation only.

Invariants
~~~~~~~~~~

k-induction needs every reachable fact that its step relies on. The harness states these
facts as assertions, and the tasks prove them. The flush task assumes the ``h_*`` and
``l_*`` invariants. The ``clear`` task assumes none. The ``safety`` and
``flush_local`` tasks prove them in a model with the same assumptions or fewer, so no task
assumes what it proves.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Invariant
     - Statement
   * - ``h_window_agrees``
     - The sequencer's window, slot counter and flush state equal the checker's.
   * - ``h_window_formed``
     - Slots follow the shift count, slot tags match the window, and a later round of an
       experiment sits right behind its predecessor with the sequence number one higher.
   * - ``h_stream_agrees``
     - The stream state of the harness follows the newest entry, and every position's
       experiment is at most its position behind the newest.
   * - ``h_match_agrees``
     - The marker comparison made a cycle early is current outside a clear, and a retire
       push happens only in stage A.
   * - ``h_queue_agrees``
     - The commit queue's rounds and markers are the owed results, in order.
   * - ``h_queue_formed``
     - Queue pointers, drain flags, slots, fold flags and the job count are consistent, the
       drain pulses owed equal the phases still open, and only the head's copy, capture and
       walk flags are set, in that order. With a memory-2 bank a valid round other than the
       newest has had its Z capture. A head that still owes a walk with live folds has at
       most one descriptor behind it, and no swap meets a round or marker in the queue.
   * - ``h_walk_agrees``
     - The row walk belongs to the head descriptor. Each of its four stages holds one row of
       one side, rows follow each other without a gap, the X rows behind the Z rows, and the
       walk age since the Z capture gives every stage's row, the X capture in the next cycle
       and the end of each side's walk.
   * - ``h_owed_agrees``
     - A fold-owed bit belongs to the head descriptor, which has a newer descriptor behind
       it, has not finished that side's walk, and holds exactly its live targets. While that
       head is the round that left at the last shift and still walks a side with live
       targets, the side's bit is set.
   * - ``h_owing_agrees``
     - The checker's counts of phase starts and drains equal the sequencer's drain flags and
       the harness's counts, and drains come in phase order. The round that the checker
       noted at the last shift is the descriptor before the newest, with its slot, fold flags
       and captures, and once it has left the queue both its captures are in and no bit is
       owed. With a memory-2 bank that round has had its Z capture. A hold's age is below the
       walk age.
   * - ``h_frame_agrees``
     - The frame unit's result and feed-forward queue hold the owed results in order.
   * - ``h_credit_agrees``
     - The feed-forward credits equal the depth less the results owed to the port.
   * - ``h_entries_sane``
     - Owed results and window positions are well formed (a marker is never valid, final
       or first, and has a cause).
   * - ``h_post_agrees``
     - Each side's post-processor busy flag in the commit unit equals the harness's open job,
       whose age stays within ``POST_RESULT_LIMIT``, and no job starts on a side with a job
       open. With the enable off no job, correction or correction walk row exists and the
       post-processed and unsolved flags are clear.
   * - ``h_clear_counts``
     - Until the first entry after a flush the window is empty and nothing but the kept
       transfer has been counted. Results less records, and results plus the kept transfer
       less transfers, equal the distances between the checker's read pointers, and
       entries exceed results by at least the results owed and the live positions before
       the oldest.
   * - ``l_queues``
     - With the outputs always ready, the feed-forward and record queues hold at most one
       entry, and the record and tag queues move together.
   * - ``l_frame``
     - The frame unit's steps follow its age, and it holds a round's result for at most 19
       cycles and a marker's for at most 3.
   * - ``l_walk``
     - The commit unit's job count equals its round and marker descriptors, and no swap comes
       while the walk issues a row.
   * - ``l_phases``
     - The sequencer's issue and drain flags agree with the pulses still owed by each
       processor, and no clear runs.
   * - ``l_records``
     - The record credits equal the queue depth less five for every result not yet out of
       the record queue.
   * - ``f_phase_a``, ``f_phase_b``
     - While a final round is tracked, phase B starts by cycle 34 of each slot and every
       drain is in by cycle 118.
   * - ``f_work``
     - The commit and frame units' work left, counted in cycles per engine and frame state,
       is done by cycle 300 of each slot.
   * - ``f_slot_timed``, ``f_last_timed``
     - Every flush slot ends when the timer reaches 320, and the tracked round is committed
       in its slot at the oldest position before that.
   * - ``f_age_timed``, ``f_round_held``
     - The round's age is 320 times its position plus the timer less one, and the round
       stays in the window, then in the commit queue, until it is committed.
   * - ``c_phases``
     - As ``l_phases`` without the clause on the clear, and every wait count within its
       assumed latency.
   * - ``c_timed``
     - While the clear waits for the phases, no phase starts and the cycles since the
       request plus the cycles that the open phases can still take (an issue, then one
       drain per open phase) plus two, or one once nothing is owed, stay within
       ``CLEAR_FLUSH_LIMIT``. In the flush cycle the count is within the limit, and after
       it the flush is noted.

Ingest proof
------------

The ``ingest`` task proves the ingest of the reduced build on its own, with hard and soft
rounds. Its harness ``dv/formal/cq_formal_ingest.sv`` instantiates ``cq_ingest`` with its
bound checker and leaves the stream, the pop and the clear free, apart from three
assumptions. Reset is asserted in the first cycle only, a pop comes only with a valid head,
and a flush only while the clear is active. Any beat may carry any flags and ``tlast``, so
the proof covers hard and soft rounds of every length in any mix, with gaps, markers,
clears and a full queue. The stream master is not assumed to hold a beat that is not
taken, so the proof also covers a master that changes or withdraws its beat before
``s_axis_tready``. The reduced build's soft round is four beats, so its bins arrive in one
bin beat.

The checker keeps its own framing of the decoded beats. It counts the beats since the last
``tlast`` and takes the soft flag of each round's first beat. It also assembles the bins of
each soft round from its bin beat and keeps a copy of the round queue, with the soft flag
and the bins of every entry, that follows the pushes, pops and flushes. For the head rule
the proof form notes the head that was offered and not popped in the previous cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - ``assert_tready_low_in_clear``
     - ``s_axis_tready`` is low while a clear is active.
   * - ``assert_tready_needs_room``
     - ``s_axis_tready`` is high only while the round queue holds at most
       ``ROUND_FIFO_DEPTH - 2`` entries (14).
   * - ``assert_stage_room``
     - The entries kept in the staging and those produced in the same cycle never outnumber
       its two registers.
   * - ``assert_push_not_full``
     - Nothing is pushed into a full round queue.
   * - ``assert_head_stable``
     - A head that is offered and not popped is still offered, and unchanged, in the next
       cycle, unless a clear is active in that cycle.
   * - ``assert_marker_without_events``
     - A marker at the head carries no detection events.
   * - ``assert_clear_holds_queue``
     - While a clear is active nothing is pushed into the round queue and no head is
       offered.
   * - ``assert_clear_empties``
     - From the cycle after the flush to the first cycle after the clear, the round queue
       and the staging in front of it are empty.
   * - ``assert_round_end_rule``
     - A round ends exactly on a beat with ``tlast`` before or at the length of its first
       beat's flag, or on the last beat of that length without ``tlast``.
   * - ``assert_short_rule``, ``assert_long_rule``
     - A round is short exactly when ``tlast`` comes before the last beat of its flag's
       length, and long exactly when that last beat has no ``tlast``.
   * - ``assert_frame_agrees``
     - The beat index, the last-beat flag, the soft flag and the dropping of a long round's
       tail equal the checker's framing.
   * - ``assert_round_soft_flag``
     - A good round's entry carries the soft flag of its first beat.
   * - ``assert_marker_hard``
     - A marker at the head is never flagged soft.
   * - ``assert_head_soft_flag``
     - A popped entry carries the soft flag with which the copy saw it pushed.
   * - ``assert_queue_agrees``
     - The copy's level equals the round queue's.
   * - ``assert_read_copy_agrees``
     - The bin array's own copy of the read pointer equals the round queue's read address.
   * - ``assert_popped_bins``
     - In the cycle after the pop of a soft round, ``ingest_bin_bins`` holds the bins of
       its bin beat.
   * - ``assert_bins_held``
     - No bin beat is loaded while a soft round waits in the staging.

These are the 19 assertions of the proof form of ``cq_ingest_checker``. Its simulation form
has three more, which the proof form leaves out:

* ``assert_tready_low_in_reset`` cannot be stated in the proof, because reset is asserted in
  the first cycle only and every assertion is checked out of reset. Resets in mid-traffic
  are tested in simulation.
* ``assert_master_holds_beat`` is a rule for the stream master, which would be an
  assumption here. The harness does not make it.
* ``assert_pop_with_head`` is a rule for the sequencer. The harness assumes it.

``assert_push_not_full`` holds in the present RTL twice over. The push already requires a
queue that is not full, and ``i_room_kept`` leaves no staged entry while the queue is full,
so a push without its full term would behave the same in every reachable state.

The induction closes with five invariants of the harness. Each reads the ingest's
registers by their hierarchical names, and the task proves them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Invariant
     - Statement
   * - ``i_pointers_agree``
     - The bin array's copy of the read pointer (``round_queue_read_copy_q``) and the
       checker's copy of the queue have the round queue's pointers, and the round queue's
       write pointer is its read pointer plus its level.
   * - ``i_room_kept``
     - The round queue has room for the staged entries and two more per registered beat.
   * - ``i_experiment_formed``
     - A live round belongs to an open experiment, and full staging leaves no experiment
       open, because only a beat that aborts an open experiment twice fills it.
   * - ``i_staging_formed``
     - No staged marker is soft or carries detection events. A staged soft round has its
       bins in the assembly register, and the framing is at most one beat into the next
       round.
   * - ``i_queue_formed``
     - Every live marker of the round queue is hard and carries no events, every live
       entry has the copy's soft flag, and the bin array holds the copy's bins for every
       live soft entry.

``assert_marker_without_events`` needs the event terms of ``i_staging_formed`` and
``i_queue_formed``. With the harness as it was before they were added, the task ends
undecided, its induction step failing on that assertion, because the step may start from a
state that holds such a marker.

The chain tasks assume a head rule of their own (``cq_formal_stream`` with ``CLEARS``
set). When the head was valid and not popped in the previous cycle and no clear is active,
the head is valid and unchanged. ``assert_head_stable`` states exactly that rule on the
same signals, because ``cq_top`` connects the ingest's head, valid flag, pop and clear
straight to the sequencer and resets the ingest from the same ``rst_n_sync``. Both read the
clear's active flag in the cycle that is checked, not in the cycle in which the head was
noted. The assumption reads the previous cycle's valid flag without its reset, and the
checker notes a held head only out of reset. The two agree, because no head is offered in
reset. The ``ingest`` task therefore proves the chain's head assumption in full, both that
the head stays valid and that it stays unchanged, for a sequencer that pops only a valid
head and flushes only inside an active clear, which are the ingest harness's own
assumptions. In simulation the same rule is a concurrent assertion in every top-level test
that binds the checkers, which leaves out only the port-level tests.

With this rule the ``ingest`` task was run alone and proved all 24 of its assertions by
k-induction in 6 s. ``make formal`` was not run again with it.

The ``ingest`` task was run alone on the present RTL with these 19 checker assertions
(``sby`` on ``dv/formal/ingest.sby`` with the task ``ingest``, as ``make formal`` starts
it). It proved all 24 of its assertions, the 19 of the checker and the five invariants, by
k-induction in 5 s. One ``make formal`` was then run on the same RTL with a layout sharing
the machine (load average 9 to 11 on 8 cores). It took about 3.3 minutes, every task passed,
and all 101 lines of its summary read PASS, 95 assertions proven by k-induction and the six
of the ``writes`` task bounded at 20 cycles. The ``ingest`` task took 30 s in that run,
which is the time that the task table gives. The other rows of that table keep the times
of the run named below it.

Faults planted in copies
~~~~~~~~~~~~~~~~~~~~~~~~

The faults in the table below are deliberate test bugs, each planted in a copy of the RTL
and never in the product. On every one the ``ingest`` task ended undecided, with its
induction step failing on the assertions named in the second column. Its base case, which
checks steps 0 and 1 (step 0 is the reset cycle), passed on every fault, so the task does
not by itself show that a fault is reached from reset. A cover run of the same model,
which is not part of ``make formal``, reached the check of a popped soft round's bins in
cycle 9 from reset.

A bounded run from reset shows that a fault is reached. It uses a copy of
``dv/formal/ingest.sby`` with mode ``bmc`` and the depth given, and the engine option
``--keep-going``, so that it reports the first step at which each assertion fails rather
than stopping at the first one. The third column gives the assertions that failed and
their first step. The first three faults were not run in a bounded check. The third was
planted before the bin array moved onto the round queue's pointer control, when the bin
queue still had pointers and a level of its own, so it has no counterpart in the present
RTL and was not planted again.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Fault planted in a copy
     - ``ingest`` task (undecided, induction step failed)
     - Bounded run from reset
   * - The Z bins are read four bits above their nibbles
     - ``i_staging_formed``
     - not run
   * - The first beat's soft flag is ignored, so every round has the hard length
     - ``assert_frame_agrees``
     - not run
   * - The bin queue ignores the soft clear's flush (planted in the RTL before the shared
       pointer control)
     - ``assert_bins_in_step``, since removed with the bin queue's own level, and
       ``i_pointers_agree``
     - not run
   * - The bin array's read pointer copy returns to 0 at a soft clear's flush
     - ``assert_read_copy_agrees``, ``i_pointers_agree``
     - depth 16: ``assert_read_copy_agrees`` and ``i_pointers_agree`` at step 7, and
       ``assert_popped_bins`` at step 14
   * - ``s_axis_tready`` ignores an active clear
     - ``assert_tready_low_in_clear``
     - depth 16: ``assert_tready_low_in_clear`` at step 2, and no other
   * - The room rule of ``s_axis_tready`` asks for one free entry beyond the staged and
       registered ones instead of two
     - ``i_room_kept``
     - depth 24: ``i_room_kept`` and ``assert_tready_needs_room`` at step 19
   * - The push ignores a full queue, and the room rule asks for one free entry instead of
       two
     - ``i_room_kept``
     - depth 30: ``i_room_kept`` and ``assert_tready_needs_room`` at step 19,
       ``assert_push_not_full`` at step 25, ``assert_queue_agrees`` and
       ``i_pointers_agree`` at step 26, and ``i_queue_formed`` at step 28
   * - The round queue's array is written at the read address
     - ``i_queue_formed``
     - depth 16: ``assert_head_stable``, ``assert_head_soft_flag``, ``assert_marker_hard``,
       ``assert_marker_without_events`` and ``i_queue_formed`` at step 6
   * - A short or long round does not close its experiment
     - ``i_experiment_formed``
     - depth 16: ``i_experiment_formed`` and ``assert_stage_room`` at step 5, and
       ``i_staging_formed`` at step 6
   * - A short or long round's marker carries the round's detection events
     - ``i_staging_formed``
     - depth 16: ``i_staging_formed`` at step 4, and ``i_queue_formed`` and
       ``assert_marker_without_events`` at step 5
   * - The head's valid flag drops for one cycle when a round is pushed behind a single
       waiting entry, with no pop and no clear
     - ``assert_head_stable``
     - depth 16: ``assert_head_stable`` at step 6, and no other

The last fault withdraws a head without a pop or a clear, which the earlier head rule
(withdrawn or unchanged) allowed. With that rule the ``ingest`` task proved every assertion
on the fault, and the bounded run to depth 16 found no failure. In simulation
``top_reduced_backlog`` reaches the fault at time 7415, the 742nd rising clock edge. There
``assert_head_stable`` fails the test, although its scoreboard matches every commit.

The fault for ``assert_push_not_full`` changes two lines. A push without its full term
alone behaves the same in every reachable state, as given above, so no assertion could
catch it. The room rule is therefore weakened as well, which lets a staged entry meet a
full queue. That single-line variant was not run.

Processor and store proofs
--------------------------

The harness ``dv/formal/cq_formal_proc.sv`` instantiates ``cq_top`` of the reduced build and
binds ``cq_boundary_props_checker`` into it with ``rtl/checkers/cq_binds_boundary.sv``. The
proofs keep the control of the units that decide where a processor reads and writes, and
cut only the units that hold or compute values:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Unit cut
     - Why it can be cut
   * - ``cq_store_bank``, ``cq_store_syndrome``
     - They hold the posterior, channel, check-message and syndrome values. Their outputs
       become free inputs, so every value that a real bank could return is admitted.
   * - ``cq_proc_check``
     - The check node's minima, signs and parity are values. The write-back takes its
       addresses from the edge buffer's sideband and its own counters, not from the
       messages.
   * - ``cq_prior``
     - The prior is a value.
   * - ``cq_post``
     - The engine computes values. Its busy levels and results follow the job contract of
       the chain proofs, so a correction walk and its hold on the processors' finishes can
       come at any time that the contract allows.
   * - ``cq_ingest``, ``cq_regs``, ``cq_cfg_tables``, ``cq_obs_frame``, ``cq_result_dma``
     - As in the chain proofs, their outputs are free and constrained below. The frame unit's
       ready and idle outputs only hold back the commit unit and the sequencer.

The units kept are the sequencer with its phase control, both window processors with their
walk, issue, read stages, edge buffers and write-back, the store's block states and
scoreboard, and the commit unit with its walk. The value half of each edge buffer and the
arithmetic of the read stages drive only cut units, so the proof front end removes them.

The harness makes the chain proofs' assumptions on the reset, the round queue and the
ingest rules from the same files, with ``CLEARS`` off, and assumes that
``CTRL.soft_clear`` is never written. Two more differ:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Assumption
     - Reason
   * - The active bank changes only in the cycle after ``seq_cfg_swap``. Every row holds at
       most ``LAYER_MAX`` entries, each of its first ``count`` entries has a coupling of at
       most 3 and a column block below ``COL_BLOCKS``, and no two of them share a coupling
       and a column block. The bank's ``memory3`` flag is set exactly when one of these
       entries has coupling 3.
     - These follow from the rules of the table check (:doc:`interface`, Table swap), whose
       column block limit from ``CODE_DIM`` is tighter. The processors never read an entry
       past ``count``.
   * - The processors are not constrained.
     - They are in the model.

No latency bound is assumed, because no task of this set proves a bound in cycles.

Properties
~~~~~~~~~~

The checker names each physical slot by the round that the sequencer's window holds in it,
and counts a generation per slot that changes with every round that enters it. It counts,
for every column block of every bank, the reads accepted less the posterior write-backs,
and, for every check row, the syndrome reads less the check-message writes, each with the
generation of its slot at the read. A bank is marked captured from the commit unit's
capture of the round that still holds the slot until the slot is refilled. A valid round
that leaves its slot before one of its captures keeps that bank owed until the capture.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Rule
   * - ``a_read_isolated``
     - Every accepted variable read joins the check round of its layer and a variable round
       on the same side, both valid, of one experiment, the variable round at most three
       rounds older. No read reaches a round of another experiment, an empty round, a marker
       or a round that has left the window.
   * - ``a_row_isolated``
     - Every check-message and syndrome read names a slot that holds a valid round.
   * - ``a_read_not_pending``
     - No read is accepted for a block that has a read still owed its write-back, and no two
       processors are accepted for one block in one cycle. No read passes a pending write.
   * - ``a_pending_agrees``
     - The store's pending bits equal the reads still owed a write-back, and no block owes
       more than one.
   * - ``a_write_after_read``
     - Every posterior and channel write names a block whose read is still owed it.
   * - ``a_write_isolated``
     - A write lands in the round whose read it follows, which is not captured. It may land
       in a refilled slot only while the round that left it still owes that bank its
       capture.
   * - ``a_row_write_isolated``
     - Every check-message write names a row whose syndrome its layer read, in the same
       round.
   * - ``a_committed_untouched``
     - No read, check-row read or check-message write reaches a captured round, and no read
       reaches a bank still owed to the round that left the slot.
   * - ``a_capture_complete``
     - A capture finds every read of its bank written back.
   * - ``a_fold_isolated``
     - Element k - 1 of every fold lands in the round of the committing round's experiment k
       rounds younger, before that round is captured.
   * - ``a_finish_not_held``
     - No layer reads its check round's syndrome, which is where it finishes, while
       ``commit_proc_fold_hold`` is set for that bank.
   * - ``a_write_after_capture``
     - No posterior, channel or check-message write lands in a bank from its capture until
       the next read of that bank, which only the round that claims the slot may make. This
       covers the time in which the other side of the slot's retired round is still
       uncaptured. A capture that comes after the shift, once the new round has read the
       bank, does not seal it, because the new round's own write-back may follow.
   * - ``a_z_bank_held``
     - While the round that left a slot still owes its Z capture, the slot's Z bank takes no
       write whose read came after the shift that refilled the slot.

The same properties run as concurrent assertions in every top-level test, on the shipped
build as well, where a phase B write-back can land after the shift that refills its slot
while the bank waits for its capture. Together with the chain proofs' ``a_fold_hold_live``
and ``a_fold_owed_covers``, ``a_finish_not_held`` says that no layer finishes on a
syndrome that a fold still changes.

Invariants
~~~~~~~~~~

The ``reads`` task proves these invariants of ``cq_formal_proc`` together with its two
properties. The ``scoreboard`` task assumes them, which is sound because the ``reads`` task
runs the same model with the same assumptions and assumes nothing that the
``scoreboard`` task proves.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Invariant
     - Statement
   * - ``h_window_formed``
     - Occupied positions carry the slots that the shift count gives, a marker is never
       valid, first or final, a table swap meets no valid round, and a later round of an
       experiment sits right behind its predecessor with the sequence number one higher.
   * - ``h_stream_agrees``
     - The stream state of the harness follows the newest entry, and an open experiment has
       a valid newest round and no flush.
   * - ``h_match_agrees``
     - The marker comparison made a cycle early is current, and no soft clear runs.
   * - ``h_phase_agrees``
     - Each processor's open phase matches the sequencer's issue flag, its walk, issue and
       read stages and its finish queue hold work only inside an open phase of the
       sequencer's current phase, its layer queue pointers agree with the count, the
       walk's one-hot copy of its block row agrees with the row, and the checker's note of
       the last accepted read matches the first read stage. In the cycle
       of a retire push every processor's phase is closed and the phase A start is on its
       way.
   * - ``h_found_live``, ``h_queue_live``
     - Every layer that the walk holds or queues is on the phase's side, sits at the window
       position of its slot, and has only live entries whose variable round is valid, of
       the check round's experiment and at most three rounds older.
   * - ``h_choice_live``, ``h_tags_live``
     - The same for both prepared choices of the issue stage and for the edges in the two
       read stages.
   * - ``h_bins_formed``
     - No empty position or marker is soft. Each bin buffer entry holds the slot and soft
       flag of its window position, one position behind while ``seq_store_shift.valid`` is
       high, and the round that the harness noted at the entry's load is the round at that
       position.

With them the ``reads`` task also proves ``a_soft_bins_own``: no variable read request of
processor 0 meets the store's shift pulse, and every read request of processor 0 for a
measurement block of a valid soft round from a layer of the check round at position 0 hits
exactly the bin buffer entry of that round's position, loaded at its own shift.

For the ``scoreboard`` task the harness notes, for every read that a processor's issue
stage has accepted, the edge-buffer slot that it takes, its accumulator, its rank, its
block and a parity that tells the layer open on that accumulator from the one being
written back. The task proves these invariants together with its five properties:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Invariant
     - Statement
   * - ``w_blocks_held``
     - Every block's read count equals the number of held edge-buffer slots, over both
       processors, whose edge names it, and every held edge names a block inside the window.
   * - ``w_stages_held``
     - The three read stages hold distinct held slots of the layer open on their
       accumulator, with the noted rank and block. An edge flagged last is the youngest of
       a fully issued layer, and such a layer has its last edge in a read stage or waits in
       the finish queue until it is handed to write-back. Every held slot past the second stage holds its block in the
       edge buffer's sideband.
   * - ``w_finish_held``
     - The finish queue's pointers agree with its count of at most two. Every layer that
       waits in it, in the launch register or in the finish register is fully issued and in
       flight on an accumulator of its own that no edge in the read stages uses, apart from
       its own last edge in the third stage, and names a check round that holds a valid round.
       A layer that finishes with its last entry has no finish waiting before it, and neither
       it nor a launched layer reads a held syndrome.
   * - ``w_layers_held``
     - Each accumulator's pending count is its written-back layer plus its open layer. The
       open layer's held edges number its accepted reads, with distinct ranks below its
       size, and those past the second stage sit in the slot map at their rank. The
       written-back layer's held edges are exactly its ranks from the current write-back
       index on, all in the buffer and in the slot map, the current one in the write-back
       register with its block. While both layers exist the older is being written back,
       its last lookups precede the newer layer's first slot-map write, and no edge of the
       newer layer has passed the second stage.
   * - ``w_choice_held``
     - The issue stage continues the open layer of its accumulator: its issued entries
       are live entries of the queue head whose ranks the held edges carry, the walk's
       registered write-back order of the found layer is strict and total, the queued
       layers rank their live entries as a permutation of their size, and the prepared
       choice is a live entry not yet issued, with its rank, size, first and last flags.

What these tasks leave open
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules on where a write lands (``a_write_isolated``, ``a_row_write_isolated``) and the
capture and fold rules would need invariants that tie the slot generations, the check-row
counts and the commit queue to the processors' layers and the sequencer's phases. These
are not written, so k-induction does not close for them, and a bounded run from reset is
all that ends within the time limit:

* The ``writes`` task checks every trace of 20 cycles from reset. A cover run of the same
  model, which is not part of ``make formal``, put the first accepted read in cycle 9 and
  the first write-back in cycle 13. The depth therefore covers the first layers of the
  first round after reset, whose edges all join that round with itself. It reaches no
  second round, no overlap of two phases and no refilled slot.
* ``a_committed_untouched``, ``a_capture_complete`` and ``a_fold_isolated`` are not in any
  task. A capture needs the first round at the oldest position, three shifts after it
  enters. A cover run found no capture in 22 cycles, and deeper runs did not end within the
  time limit, so a bounded task would pass without reaching a capture or a fold.
  They run in every top-level test. That a fold stays in its own experiment is also
  proven, with the processors cut, by the chain proofs' ``a_fold_isolated``.
* ``a_write_after_capture`` and ``a_z_bank_held`` are in the ``writes`` task, whose 20
  cycles reach no capture, so that task does not test them. Their sequencer and commit
  halves are proven without a bound by the chain proofs: a capture follows the drains of
  every processor that writes its side (``a_capture_drained``), and the retired round's
  banks are refused to reads until their captures (``a_retired_blocked``). That a drain
  follows every write-back of its phase, and that the store refuses a blocked read, are
  asserted by the processor and store checkers in simulation only.

Every property of this section but ``a_z_bank_held`` and ``a_soft_bins_own`` was seen to
fail once with a fault planted in a copy of the RTL. No planted fault is recorded for those
two, which were added later:

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Fault planted in a copy
     - Run
     - Failed assertion
   * - The walk ignores first rounds between the check and variable rounds
     - ``reads`` task; ``top_reduced_back_to_back``
     - ``h_found_live``; ``a_read_isolated``
   * - The walk ignores the check round's valid flag
     - ``reads`` task; ``top_reduced_smoke``
     - ``h_found_live``; ``a_row_isolated``
   * - The store's ready ignores the pending bit
     - ``scoreboard`` task
     - ``a_read_not_pending``
   * - The scoreboard never sets a pending bit
     - ``scoreboard`` task
     - ``a_pending_agrees``
   * - Write-back names the check bank for the posterior
     - ``scoreboard`` task; ``top_reduced_smoke``
     - ``a_write_after_read``; ``a_write_after_read``, ``a_pending_agrees``
   * - Write-back names the variable bank for the check message
     - ``top_reduced_smoke``
     - ``a_row_write_isolated``
   * - The Z capture does not wait for its drain pulse
     - ``top_reduced_smoke``
     - ``a_committed_untouched``, ``a_write_isolated``
   * - The Z drain pulse follows the first processor instead of the last
     - ``top_smoke``
     - ``a_capture_complete``
   * - The fold lands in the committing round's own slot
     - ``top_reduced_smoke``
     - ``a_fold_isolated``
   * - A layer's finish ignores the fold hold
     - ``top_m3_reduced_backlog``
     - ``a_finish_not_held``
   * - The Z capture does not wait for its drain pulse, memory-3 code
     - ``top_m3_backlog``
     - ``a_write_after_capture`` (:doc:`design_review`, Later L2)

What is not proven
------------------

* The chain proofs cut the processors. Their reads are proven to stay with live rounds of
  one experiment by the ``reads`` task, and the write-after-read and scoreboard rules by
  the ``scoreboard`` task. The rounds and check rows that writes land in are checked to a
  bounded depth only, and the capture and fold rules of ``cq_boundary_props_checker`` in
  simulation only (`What these tasks leave open`_).
  In simulation they are also checked by ``a_edge_isolated``, the window processor checker
  (no write without a read, one write-back per read of a layer) and the store checker (a
  write-back only to a pending word).
* The chain proofs cut the store, so they show that the right bank is named at the right
  time, not that the bank still holds the committing round's signs. The processor proofs
  keep its states and scoreboard but cut its arrays, so neither set proves a value.
* That a FRESH soft measurement block is first read by processor 0 from a layer at position 0
  is a property of the schedule over several slots. ``cq_boundary_props_checker`` asserts it
  in simulation only (``a_soft_read_bins``, ``a_soft_read_layer``). The ingest is cut, so the
  proofs show which entry a read finds, not the bin values.
* The processor proofs assume no soft clear. The clear is followed by their checker in
  simulation.
* Resets after the first cycle are not in the proof model, and a table swap is seen only as
  the sequencer sees it (the pending flag and the active bank). The gap in experiment
  numbers after a clear (at most 31) is a reading of the ingest, not a proof.
* The clear bound holds under the assumed processor latencies, which the processor checker
  asserts in simulation only.
* The ingest proof runs on the reduced build, whose soft round has one bin beat. The
  shipped build's ten bin beats and its bin queue of macros are checked by the same
  assertions in simulation, in the soft tests of ``dv/tests.list`` (``top_soft_*`` and
  ``top_stim_soft``, ``top_stim_mixed`` and ``top_stim_meas_shift``).
* The proofs run on the reduced build only. The shipped build runs the same properties in
  simulation. In the reduced build a capture of either bank kind waits for the phase B drains
  of both processors, so the proofs do not tell the two capture rules apart. The shipped
  memory-2 rule (Z after processor 3's phase A drain) and the memory-3 rule for processors 2
  and 3 are checked by ``a_capture_drained`` in simulation only.
* Of the chain proofs, only the clear bound is proven without a bound with the
  post-processor on. The ``safety`` and flush tasks assume the enable off, because their
  invariants describe a commit unit without jobs and a walk without correction rows. With
  the enable free the ``safety`` induction step fails first on ``h_post_agrees``. The
  invariants that a proof with the enable free needs are not written: the
  correction rows in the walk's four stages, the job and correction flags against the
  engine state and the queue, and the longer stay of the head descriptor. With the enable
  on, the post-processor properties ``p_*`` are checked by ``post_path`` to 40 cycles
  only. Ordering, nothing lost or repeated, isolation, the correction folds' targets and
  holds, and the flush bound with the post-processor active on the final round are in no
  proof with the enable on. They are checked in simulation only, by the chain and commit
  checkers in every top-level test (the flush bound by ``a_flush_bound`` in
  ``top_post_m3_flush_latency``).
* The engine is cut in every proof that contains the commit unit, so the values that it
  computes are in none of them. Its port contract is assumed there and asserted in
  simulation.
* ``a_fold_owed_bound`` counts from the capture of the hold's side. The wait from the shift
  to that capture is the processors' drain time, which the window processor checker bounds
  in simulation only.
