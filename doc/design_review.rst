Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. They
worked concrete cases through the plan and reported faults that they could show. A second
reading of the plan added six more cases (S1 to S6). The result DMA, the soft clear and the
flush that stops once the window is empty changed the architecture, and a third reading by
a reviewer who had no part in them added seven cases (T1 to T7). The third read stage, the
slot-time bound of the table check, the storage rule and the soft clear's bounds changed it
again, and a fourth reading by a reviewer who had no part in them added seven more (U1 to
U7). V1 records the budget that the first review left to synthesis. The table keeps each
failing case, its severity, the fix taken into the specification, and the test or run that
covers it. Test names are those of ``dv/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Back-to-back experiments at the nominal rate. The flush timer fires while the old
       final round is still in the window, an empty round lands between two rounds of the
       next experiment, and the fold is misrouted.
     - High
     - Flushing starts when a final round or marker enters and stops when any round
       enters or when no valid round or marker is left in the window, so empty rounds only
       follow the end of an experiment.
     - ``top_back_to_back``, ``top_flush_stop``, ``top_reduced_flush_stop``, and the chain
       checker's assertion that no empty round lies between two valid rounds of one
       experiment
   * - R2
     - A swap after reset or after an abort waits for a final round that never comes, or a
       swap fires under the live rounds of the next experiment.
     - High
     - The swap binds to the next first round at the head of the round queue, which waits
       for an empty window and idle commit and frame units.
     - ``top_swap``
   * - R3
     - A gap is found while rounds of the same experiment are still queued. They later
       enter as a live experiment with no final round, and the error record overtakes
       older records.
     - High
     - An abort marker follows the last good round through the round queue, clears the
       experiment in the window when it enters and emits the error record when it leaves.
     - ``top_errors``
   * - R4
     - A soft clear in the middle of a burst leaves W beats owed, late B responses
       underflow the count, and the feed-forward valid drops before ready.
     - High
     - The clear finishes issued bursts and holds a presented feed-forward transfer.
     - ``top_ring_clear`` (soft clears with W beats and responses owed, with a stalled
       feed-forward transfer, during a flush and with a response error set),
       ``result_dma``, the bound AXI master checker, the chain proofs of
       :doc:`formal` (only the kept transfer left after the flush), and ``make gate``
       (every control output known once reset is released, from unknown flops, on the
       netlist)
   * - R5
     - The ring-full test uses the tail, so bursts in flight overwrite unread records, and
       an error response followed by OKAY exposes unwritten records.
     - High
     - An issue pointer advanced at AW decides fullness, and an error response freezes the
       tail.
     - ``top_ring_full``, ``top_ring_errors`` and ``result_dma`` (full ring, free room of 0
       to 3 records, an error on the first, second or last of four bursts in flight
       followed by OKAY responses)
   * - R6
     - The commit unit waits on the scoreboard bit that processor 0 set in the reused bank,
       while processor 0 waits on the commit: deadlock.
     - High
     - The commit unit reads all 240 sign bits of a side in one cycle on a drain signal,
       and reads of the reused bank wait only for that capture.
     - ``top_backlog`` (a round always waits at the barrier), ``top_first_round``, and the
       store checker's assertion that no write lands in a bank whose capture is pending
   * - R7
     - The crossbar steers by phase, so writes that drain past the barrier are lost or
       collide with the next phase's writes.
     - High
     - Every access carries its bank tag, and each posterior bank has a write port for even
       and one for odd processors.
     - ``store`` unit test (overlapping drains), ``top_short_first_layer``, and the store
       checker's assertions on colliding and unmatched writes
   * - R8
     - One 32-byte record cannot hold 480 fault bits, and the room check counts too few
       records.
     - Medium
     - Three fault records per round, and five records reserved per round.
     - ``top_continuous`` and ``top_ff_bursts`` compare every record on the internal record
       port with the model, fault records included, and the host model compares every
       record that reaches the ring with the record port's.
   * - R9
     - Edge buffers carrying the channel term put storage over the limit, and the
       accumulators were not counted.
     - Medium
     - The channel term has its own array, and every message, posterior, channel and prior
       holder is counted.
     - ``make synth`` storage table, see the README
   * - R10
     - The final round reaches position 11 only after 11 flush slots and retires at the
       12th, too late for the end record.
     - Medium
     - The round at position 11 commits as soon as its last iteration drains.
     - ``top_ring_flush_latency`` asserts the end record's write response within 12 x 320
       cycles of the final round's entry, with write backpressure. A slower bus misses it
       (T1).
   * - S1
     - A column block that nothing reads in its first slot turns STALE at the next shift
       and is then used with another round's posteriors, and the commit reads old signs of
       unread blocks.
     - High
     - A block stays FRESH until its first read, and the commit reports no fault for a
       FRESH block.
     - ``top_h1_only_block`` (a column block that only H1 reaches), ``store`` and
       ``window_proc`` unit tests
   * - S2
     - With short phases during a flush, the fold into the next rounds lands after the
       oldest processor has read their syndromes.
     - High
     - The commit unit marks the target rows fold-busy, and a processor does not start a
       layer on a busy check round.
     - ``top_back_to_back`` (flush with a following experiment), ``top_errors``, and the
       commit checker's assertion that no syndrome read meets a pending fold
       (``a_syndrome_after_fold``). Coupling memory 3 replaced the fold-busy wait at a
       layer's first read by the fold-owed bits and a wait at the layer's finish (Memory C2
       below), which the processor checker asserts (``a_finish_not_held``)
   * - S3
     - The room check at the shift does not cover the round that commits next, so the
       record queue overflows.
     - High
     - Output room is reserved at the shift that moves a round into the oldest position.
     - ``top_ff_bursts`` and ``top_backlog`` (feed-forward held while rounds wait), and the
       chain checker's credit assertions
   * - S4
     - Clearing a DMA error with bursts outstanding lets a late OKAY move the tail over
       unwritten records.
     - High
     - The DMA restarts at the tail only after every burst issued before the clear has
       answered, and none of those responses moves the tail.
     - ``top_ring_errors`` and ``result_dma`` (error cleared with three responses owed, and
       a late failure during the wait)
   * - S5
     - A table with two entries on one column in one row, or a write-back order that is not
       a permutation, hangs the scoreboard.
     - High
     - The table check refuses two entries on one column. The table no longer holds a
       write-back order, because the processors rank the write-backs themselves.
     - ``top_swap`` (six kinds of refused table)
   * - S6
     - In the reduced build side Z is committed before its last update, because the span
       does not exceed the coupling memory.
     - Medium
     - Where the span does not exceed the coupling memory, both sides are captured after
       phase B of every processor.
     - The ``top_reduced_*`` tests, bit-exact against the model on the reduced build
   * - T1
     - Final rounds with idle input and write responses delayed up to 150 cycles. The end
       record's address leaves about 3,710 cycles after the final round's entry, so its
       response arrives after the 3,840 cycles of use case 2.
     - Medium
     - None in the design. The specification states the bus response time that the budget
       needs (:doc:`interface`, Write bursts).
     - ``top_ring_flush_latency`` meets it with the stated bus.
       ``top_ring_flush_latency_slow_bus`` (answers delayed up to 150 cycles) missed it
       until the commit walk took a block row a cycle, and now meets it, so it is no longer
       a listed known issue.
   * - T2
     - A soft clear requested in the cycle that a pending swap fires. The banks swap, the
       flush then drops the waiting round, and the swap is lost instead of staying pending.
     - Medium
     - A soft-clear request masks the swap pulse, so the swap stays pending. A swap that
       took effect earlier stays in effect.
     - ``top_clear_swap`` (both outcomes, with the race cycle hit)
   * - T3
     - ``rst_n`` while an address waits for ``awready`` or W beats are owed. The valid drops
       without its ready, and a later burst would supply the owed beats.
     - Medium
     - The specification requires ``rst_n`` to be asserted with the reset of the bus and
       of the feed-forward consumer, and names the soft clear for a reset in traffic.
     - ``top_ring_reset``, whose bus model is reset with the block, and ``make gate``
       (``awvalid``, ``wvalid`` and ``bready`` known once reset is released, on the
       netlist)
   * - T4
     - The idle cycles at an experiment boundary, which use case 2 refers to, were not
       documented.
     - Medium
     - A boundary cost table in :doc:`decoder` (Shifts, flush and abort).
     - ``top_boundary_costs`` measures each case against its bound
   * - T5
     - The record description said that every body bit not named was 0, while the end and
       error records carry the frame and round count.
     - Low
     - Wording of :doc:`interface` (Records).
     - ``top_errors`` compares every error record with the model
   * - T6
     - The documents placed the error record at the marker leaving the window, one slot
       later than the hardware emits it.
     - Low
     - The error record follows the marker reaching position 11, in retire order.
     - ``top_errors`` and ``top_flush_stop`` check the order of outputs. The cycle is not
       measured.
   * - T7
     - A ring of four records holds three unread records, fewer than the five of a round
       with fault records, so a host that frees room only after whole rounds stops the
       chain.
     - Low
     - The specification requires the host to advance ``RING_HEAD`` past every record that
       it has read.
     - ``top_ring_wrap`` runs a ring of four records with a host that advances ``RING_HEAD``
       by the records it has read.
       Specification only for the whole-round host.
   * - U1
     - A coupling-0 table with rows of 10, 3, 1, 10 and 10 entries. The layer of one entry
       opens while the layer of three two before it still has three write-backs queued
       behind another layer, and its update would overwrite the accumulator that those
       write-backs read.
     - High
     - The accumulator is released only once that layer's write-back has started, which
       the hardware already required. The specification now says so (:doc:`microarchitecture`,
       Hazards).
     - ``top_slot_review_layers`` with the processor checker's assertion that an update and
       a write-back never meet on one accumulator. Random codes with rows of 1 to 10
       entries, run back to back so that processor 3 meets a first round, are not run.
   * - U2
     - Under the next-layer-first write-back order, tables whose consecutive rows share every
       word reach about 326 cycles a slot, over the 320 of the flush interval.
     - High
     - The table check computes a slot-time bound from the rows and refuses a bank over
       320 cycles (:doc:`interface`, Slot-time bound).
     - ``top_slot_review_shared`` (refused, bound 326), ``top_slot_refused``,
       ``top_slot_worst`` and ``top_slot_accepted`` (320 cycles measured against a bound
       of 320)
   * - U3
     - The third read stage brings the registers that hold messages, posteriors, channel
       terms or priors to 131,724 bits, over 131,072 if pipeline registers count.
     - High
     - None in the design. The storage limit counts the store's arrays, the edge buffers,
       the check-node accumulators and the tables, and a pipeline register that only
       carries a value between stages counts in the cell area, as the architecture's
       storage section states. The storage table of :doc:`decoder` lists the pipeline
       registers apart.
     - ``make synth`` storage summary and the storage table of :doc:`decoder`
   * - U4
     - The Pipeline text said the issue barrier waits only for r1 and r2, while the Hazards
       table has it wait for the message write of every layer at position 11. With the
       first reading a shift could set a row FRESH before the old message lands.
     - Medium
     - Wording. The hardware waits for the message write, and the Pipeline text now says
       so.
     - ``top_back_to_back``, ``top_flush_stop`` and the processor checker.
       ``top_m3_review_oldest_markers``, ``top_review_oldest_markers``,
       ``top_m3_review_oldest_flush``, ``top_m3_review_oldest_flush_largest`` and
       ``top_m3_reduced_review_oldest_markers`` end slots on this barrier with a final round
       alone at position 11, and each fails on mutant M71, which removes the wait.
   * - U5
     - The reduced build's proofs assume ``issued`` within 33 cycles of a start, while the
       derived table allows 85. A cycle model of the documented rules gives at most 32
       cycles with the capture interlock held, so one cycle of margin, and no case over 33
       was shown.
     - Medium
     - None in the design. The processor checker asserts the issue limit in every
       reduced-build test, so such a phase would fail its test rather than pass unproven.
       The limit is ``PROC_ISSUE_LIMIT`` of ``cq_pkg``, which coupling memory 3 raised to
       39 cycles for the fold hold (:doc:`microarchitecture`, Phase latency).
     - ``top_reduced_backlog`` (rounds back to back with feed-forward backpressure, within
       the limit). The shared-column table of the case is not run on the reduced build.
   * - U6
     - The clear bound kept the X drain at 15 cycles when the last write-back grew by one,
       so the shipped total was one cycle short.
     - Low
     - The X drain was recounted, which gave 513 cycles shipped and 498 to ``issued``.
       The bound was recounted again for the row-a-cycle commit walk, the late captures and
       the fold wait, and is now 442 cycles shipped (``CLEAR_FLUSH_LIMIT``) with 406 to
       ``issued`` (``PROC_ISSUE_LIMIT``), as :doc:`microarchitecture` (Soft clear) gives.
     - The chain property checker's clear bound in ``top_ring_clear`` and
       ``top_clear_swap``
   * - U7
     - Stale text: the README's notes on the write-back field and the storage, the stall
       list's refusal of a pending word, and the stall rule behind a longer layer.
     - Low
     - Corrected in the README and :doc:`microarchitecture` (Schedule as built).
     - No test, because the fault was in the text alone
   * - V1
     - The plan's budgets assumed a read-to-write latency of three cycles that no synthesis
       run had confirmed.
     - Medium
     - The check-node update has a stage of its own, so the latency is four cycles, and the
       slot-time bound and the clear bounds use four.
     - ``make synth`` (no negative setup slack at the slow corner), ``make pnr`` of the
       full-size ``cq_window_proc`` and of the reduced build (both corners), the
       equivalence runs of both routed netlists, and ``make gate``

Soft readout
------------

Soft readout, the first feature after the release, changed the architecture, and the plan
for it had a review of its own by a reviewer who had no part in it. Its three cases are
listed apart below under the names they carry in that review. They are not the S1 to S6 of
the second reading above.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Soft S1
     - The fixed-point against floating-point ratio was to run at the rate of use case 3,
       which was chosen for hard decoding. With soft bins the floating-point model may fail
       a handful of the 2,000 experiments there, so sampling noise decides the ratio, and
       with no failure it is undefined.
     - Medium
     - The ratio runs at a rate of its own, picked so that the floating-point soft model
       fails 1 % to 10 % of the experiments (p = 0.008). The comparison of soft with hard
       decoding stays at the rate of use case 3 (p = 0.003). Both rates are stated in
       :doc:`verification` (NumPy models).
     - ``make accuracy``, with both rates and figures in the README
   * - Soft S2
     - The bins were given in check order and rotated with the variables. With a
       measurement circulant of shift 3, the bin of check ``t`` lands on another check's
       measurement variable, and a bit-exact test still passes because the model shares
       the rule. The reduced build has 8 checks but 4 measurement variables per side, so
       its bin count was undefined.
     - Medium
     - Bins are in measurement-variable order, one per measurement variable of the build,
       and the host places each on the variable that its fault flips
       (:doc:`interface`, Soft rounds).
     - ``top_soft_meas_shift`` (code with measurement shifts 3, 8, 13, 2, 7 and 5, 12, 3,
       10, 1, against the model), ``model_selftest`` (the model against the NumPy model on
       ``meas_shift_soft.stim``, where check-order bins change 36 of 48 rounds), and the
       reduced-build tests ``top_soft_reduced_smoke``, ``top_soft_reduced_mixed`` and
       ``top_soft_reduced_errors``
   * - Soft S3
     - The bin buffer was counted as storage but the same bins in the ingest's registers
       and the round queue (about 9,000 bits) were not. Counting all of them puts the total
       over 131,072 bits.
     - Low
     - Bins are input data like syndrome bits wherever they are held and are listed
       apart. The soft prior tables count, so the total is 128,740 bits
       (:doc:`decoder`, Storage).
     - The storage table of ``make synth``, which counts the soft prior tables and lists
       the bin queue, the assembly register and the bin buffer apart

Coupling memory 3
-----------------

Coupling memory 3, the second feature after the release, changed the architecture again,
and its plan had a review of its own by a reviewer who had no part in it. Its six cases are
listed below under the names they carry in that review (C1 to C6), each with the prefix
Memory.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Memory C1
     - With a memory-3 bank the Z capture waited only for processor 2's phase B drain. In
       the flush after a final round processor 2 has no phase B work, so the capture took the
       Z signs while processor 3's phase A write-backs into position 11 were still landing.
       The mirror case hits X when processor 3's phase B work is short and processor 2's
       layer on check 8 is long.
     - High
     - A side is captured only after the drains of both processors that write it in the
       slot, so both captures of a memory-3 bank wait for the phase B drains of processors 2
       and 3 (0 and 1 in the reduced build). A memory-2 bank keeps its release capture points
       (:doc:`microarchitecture`, Coupling memory 3).
     - ``top_m3_flush_latency``, ``top_m3_back_to_back``, ``top_m3_row_h3_flush`` (flush after
       a final round), ``top_m3_aborts`` and ``top_m3_reduced_aborts`` (aborts that empty
       positions 6 to 8), ``top_m3_row_h3`` (a row of one H0 and seven H3 data entries), each
       bit-exact against the model. On a copy of the RTL that captures after processor 3's
       drain alone (``CAPTURE_PROC_FIRST`` set to ``NUM_PROC - 1``), ``top_m3_row_h3``,
       ``top_m3_row_h3_flush`` and ``top_m3_swaps_soft`` differ from the model, and every
       test named here fails through the chain property checker's ``a_capture_drained`` and
       the sequencer checker's ``a_drain_z_point``. The commit checker's
       ``a_capture_after_writers`` takes the processors that write the oldest position from
       the window shape, not from that constant, and fails on that copy in
       ``top_m3_row_h3``, ``top_m3_backlog`` and ``top_m3_reduced_backlog``. On the reduced
       build the chain proof's ``a_capture_drained`` and the processor proof's
       ``a_write_after_capture`` (no write-back into a slot after its capture) hold
   * - Memory C2
     - The fold-pending flags were set at the shift and cleared by the walk. At the nominal
       round rate the walk ends long before the shift, so the flags never cleared, processor
       3's first layer never finished and the chain hung. The same happened whenever the live
       rule skipped a fold.
     - High
     - One fold-owed bit per side, set at a shift only while the retiring round's walk of
       that side is unfinished, cleared when that walk ends whether or not it wrote, and by
       the soft clear's flush and reset. It gates a layer's finish, not its first read.
     - ``top_m3_nominal``, ``top_m3_backlog``, ``top_m3_backlog_stall`` (which hangs when the
       bit is set whatever the walk's state), ``top_m3_back_to_back``, ``top_m3_errors``,
       ``top_m3_continuous_errors``, ``top_m3_flush_stop`` and ``top_m3_continuous_long``.
       The commit checker's ``a_owed_bound`` and the chain proof's ``a_fold_owed_bound``
       (a set bit clears within the walk's bound, proven unbounded)
   * - Memory C3
     - At each phase barrier a processor's first layer shares rounds with both neighbours'
       last layers, and no offset order avoids both. The slot bound did not count these
       stalls, so the table check could accept banks over 320 cycles.
     - High
     - The slot bound adds the first layer's wait at both barriers for both neighbours from
       the real read and write-back orders, and the ordering rule covers the H3 columns
       (:doc:`interface`, Slot-time bound). The largest memory-3 code is bounded at 309
       cycles and measures 306.
     - ``top_m3_continuous``, ``top_m3_review_slot_random_03``,
       ``top_m3_review_slot_random_07`` and ``top_m3_reduced_review_slot_bound`` (half of the
       rounds as a backlog, so that the three waits occur, and the slot time held to the bound:
       313 cycles against 318, 312 against 312, and 58 against 70 on the reduced build),
       ``top_slot_m3_accepted`` (a memory-3 table at its bound of 320, measuring 316) and
       ``top_slot_m3_refused`` (a table bounded at 321, refused). ``top_m3_random_01`` to
       ``top_m3_random_20`` run at the nominal rate only, where none of these waits occurs
   * - Memory C4
     - In the reduced build the H3 fold lands in the round that processor 0 reads on side X
       in the next slot's phase A. The X capture follows processor 1's phase B drain after
       the shift, so a layer could finish on the unfolded X syndrome.
     - High
     - The fold-owed bit serves both sides in both builds and gates a layer's finish.
     - ``top_m3_reduced_backlog``, ``top_m3_reduced_backlog_ports``,
       ``top_m3_reduced_continuous``, and the chain and processor proofs on the reduced build
       with the bank kind left free (``make formal``, ``a_fold_owed_covers``,
       ``a_finish_not_held``)
   * - Memory C5
     - While a layer's finish waits for a fold, its ``v2c`` values hold ten words of the
       edge buffer, so the next layer reads only the rest, and the stall estimate was
       optimistic.
     - Medium
     - The slot bound counts the wait with the buffer as built (14 words). The buffers were
       not grown, because the largest memory-3 code is bounded within 320 cycles without it.
     - The slot bound's figures (``top_slot_m3_accepted``, ``top_m3_random_*``) and the
       storage table of :doc:`decoder` (Storage), 128,996 counted bits, of which the
       summary of ``make synth`` counts the arrays and soft prior tables (125,504 bits)
   * - Memory C6
     - A soft clear between a shift and its late Z capture left the reused Z bank held and
       the fold flags set, or let a cleared round's capture and walk write after the flush.
     - Medium
     - The clear's flush cancels pending captures and walks and resets the held banks, the
       kept FRESH masks and the fold-owed bits.
     - ``top_m3_clear_sweep_a``, ``top_m3_clear_sweep_b``, ``top_m3_reset_sweep_a``,
       ``top_m3_reset_sweep_b`` and ``top_m3_reduced_reset_sweep`` (``rst_n`` or the
       ``CTRL`` write at every cycle 0 to 60 after a shift whose round is captured late, the
       clear starting 4 cycles after its write, with a beat and an APB access in the first
       cycle after it), ``top_m3_review_clear_early`` and
       ``top_m3_reduced_review_clear_early`` (clears that start at +0 to +5 and two that
       start before the shift), the commit checker's ``a_no_fold_after_flush`` and
       ``a_flush_empties``. ``top_m3_reduced_clear_sweep`` met a burst address issued in
       the cycle after the clear write (Later L1)

Post-processor
--------------

The post-processor, the third feature after the release, changed the architecture again, and
its plan had a review of its own by a reviewer who had no part in it. Its five cases are
listed below under the names they carry in that review (P1 to P5), each with the prefix
Post.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Post P1
     - The correction's Z folds may land only after the phase-A Z layers of the next slot
       have finished, but the plan counted the correction walk in the fold-owed bit, which
       holds those same finishes. Processor 3's phase-A finishes wait for the correction,
       the correction waits for them, the issue barrier never comes and the chain hangs,
       soft clear included. The reduced build hangs the same way on both sides.
     - High
     - A separate correction-owed bit per side holds only the finishes that must see the
       correction, never the phase-A layers of the slot that the retiring shift starts, and
       the sequencer releases each side's correction walk once those phase-A finishes are
       done. The fold-owed bit never counts the correction.
     - ``top_post_every_round``, ``top_post_m3_every_round``,
       ``top_post_reduced_every_round`` and ``top_post_reduced_m3_every_round`` (rounds
       that leave detectors on both sides, half of them as a backlog, with the cycle
       watchdog), and the commit checker's ``a_post_owed_bound`` and
       ``a_correction_after_phase_a``
   * - Post P2
     - One engine that serves the sides in turn takes up to 96 cycles. With a memory-3 bank
       both walks wait for the phase-B drains, and the final round's round and end records
       cross a half-rate bus, which leaves almost nothing of the flush margin.
     - High
     - The added latency is at most 64 cycles, with one engine per side, and the flush
       figure must hold with fault records on and a memory-3 bank.
     - ``top_post_m3_flush_latency`` (post-processor active on the final round, fault
       records on, a memory-3 bank, half-rate ``awready`` and ``wready``) and the commit
       checker's ``a_post_added_latency``
   * - Post P3
     - The plan restated that a memory-2 bank captures Z after the oldest processor's
       phase-A drain. In the reduced build processor 0 still writes the retiring round's Z
       posteriors in phase B through H2, so that capture would be early.
     - Medium
     - The reduced build captures both sides of every bank after all phase-B drains, as its
       RTL already did (``MEM2_Z_AFTER_A`` is false there).
     - ``top_post_reduced_every_round``, ``top_post_reduced_directed`` and
       ``top_post_reduced_late_z``, bit-exact against the reference model
   * - Post P4
     - The memory-3 plan let the edge buffers grow to 20 words. With the captured levels that
       would put the counted storage over 131,072 bits.
     - Low
     - The edge buffers stay at 16 words, and the totals are restated from the measured
       storage.
     - The storage table of ``make synth`` and the storage count of the Decoder document
   * - Post P5
     - A correction with H2 or H3 folds but none aimed at the next round did not hold that
       round's capture, so with a short slot the next slot's phase-A finishes on later
       rounds could run before the correction's H3 fold landed.
     - Medium
     - A capture waits for the whole correction walk of its side of the round before, and
       the correction-owed bit stays set across later shifts until its walk ends.
     - ``top_post_late_z`` and ``top_post_reduced_late_z`` (a bank whose Z side has H2 and
       H3 entries and no H1, with a backlog), and the commit checker's
       ``a_capture_after_correction``

Later findings
--------------

Cases that tests found after their feature had landed are listed here with the prefix
Later.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Later L1
     - On the reduced build with a memory-3 table, a soft clear written 33 cycles after a
       shift (``top_m3_reduced_clear_sweep``) met a burst that the result DMA had decided in
       the cycle of the ``CTRL`` write. Its ``awvalid`` rose in the cycle after the write,
       where the interface allowed no new burst address. The burst completed as issued, and
       no record was lost or changed.
     - Low
     - The interface states the one-cycle lag and lets that burst complete as issued
       (:doc:`interface`, Reset and clear). The DMA is unchanged, because it decides each
       burst from registered state, as its timing needs.
     - ``top_m3_reduced_clear_sweep``, ``top_m3_reduced_clear_sweep_b`` (two such bursts,
       one with another burst in flight) and ``top_m3_clear_sweep_c`` (the shipped build,
       where a cut 65 cycles after the shift meets such a burst), each of which fails when
       it meets fewer such bursts than it does now. The host memory accepts an address only
       in the cycle after the write and reads the burst's records back
   * - Later L2
     - On a memory-3 bank whose X row 0 has no H0 entry, run as a backlog
       (``top_m3_review_no_h0_row``), the boundary checker's ``a_write_after_capture``
       fired although every commit matched the model. Processor 0 reads the new round's X
       check row of the refilled slot 8 to 12 cycles after the shift, the retired round's X
       capture comes at +14, and the new round writes the row back at +15. The checker
       sealed a bank at its capture until the next read of it, so the new round's own
       write-back looked like a late write of the retired round.
     - Low
     - The design is unchanged, because the store refuses only the variable reads of a held
       bank and the capture takes only the retired round's posterior signs. The checker no
       longer seals a bank at a capture that follows the shift once the new round has read
       that bank since the shift. A late posterior write-back of the retired round still
       fails ``a_capture_complete``, ``a_write_isolated`` and the store checker, and a late
       channel write fails ``a_write_isolated``. A late check-row write-back that lands
       between such a capture and the new round's next read of the bank is caught only by
       the store checker's ``a_cmsg_newest``.
     - ``top_m3_review_no_h0_row`` and ``top_m3_reduced_review_no_h0_row`` with the
       checkers on, on the generated codes ``largest_m3_no_h0`` and ``reduced_m3_no_h0``,
       which meet the case twice and once. The bank of the finding was written by hand and
       was not a CSS code. On the reduced build it met the case 22 times, but no legal code
       tried there met it more than once. The mended assertion still fires on real late
       write-backs: in
       ``top_m3_backlog`` on a copy of the RTL whose Z capture does not wait for its drain
       pulse, and in ``top_m3_row_h3``, ``top_m3_row_h3_flush`` and ``top_m3_swaps_soft`` on
       the copy of Memory C1 that captures after processor 3's drain alone
   * - Later L3
     - An experiment is aborted right behind a round whose residual the post-processor
       solved with a correction that has an H1 part (early first round, gap, short or long
       round). The marker enters at the shift that retires that round and clears the
       correction's targets, but the correction walk, the correction-owed bit and the post
       hold took the targets from the round's own ``fold_live_k``, which describe the window
       before that shift. A cleared target owes no Z capture or syndrome copy, so nothing held
       the shift that gave its slot to the next experiment's first round, and the fold landed
       there. In the reduced build that round left the feed-forward port with X flips and
       frame 0x0001. In the shipped build its record carried flags 0x2901 and a nonzero X
       residual, also when that round came 200 or 2,000 cycles later.
     - High
     - The correction walk, the correction-owed bit and the post hold take the targets from
       correction live bits that the descriptor pushed at the retiring shift gives, and a
       retired round with none of them set drops its correction (Microarchitecture document,
       Post-processor).
     - ``top_post_abort_fold``, ``top_post_m3_abort_fold`` and
       ``top_post_reduced_abort_fold``, the commit checker's ``a_fold_from_walk`` and
       ``a_post_hold_valid``, and mutant M90, which ``top_post_reduced_abort_fold`` kills
