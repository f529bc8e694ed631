Microarchitecture
=================

The decoder is one synchronous block. Rounds enter through the ingest, wait in its round
queue, and enter the window at a shift. Four window processors iterate on the window
between shifts, the commit unit turns the oldest round into faults, residuals and folds,
and the frame unit turns those into feed-forward transfers and records. This page
describes what the RTL does, unit by unit, so that you can read the code and integrate the
block. The decoded values are defined in :doc:`decoder` and the ports and registers in
:doc:`interface`. Neither is repeated here.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Unit
     - Module files
     - Job
   * - Syndrome ingest
     - ``cq_ingest.sv``, ``cq_fifo_ctrl.sv``, ``cq_ram_1r1w.sv``, ``cq_ram_1r1w_reg.sv``
     - Stream slave, round assembly and checks, detection events, bin assembly, 16-entry
       round queue and the bin queue beside it
   * - Registers
     - ``cq_regs.sv``
     - APB4 completer, control, status, interrupts, counters, table forwarding
   * - Configuration tables
     - ``cq_cfg_tables.sv``, ``cq_cfg_slot_check.sv``, ``cq_cfg_slot_memory3.sv``,
       ``cq_cfg_slot_pkg.sv``
     - Shadow and active banks, table check and slot-time bound with its memory-3 terms,
       swap, observable rows
   * - Prior unit
     - ``cq_prior.sv``
     - Combinational prior lookup for each processor's read, from the class table padded to
       16 column blocks
   * - Bin buffer
     - ``cq_bin_buffer.sv``
     - Bins of the rounds at positions 0 to 3, soft prior lookup for processor 0
   * - Message and posterior store
     - ``cq_store.sv``, ``cq_store_bank.sv``, ``cq_store_scoreboard.sv``,
       ``cq_store_state.sv``, ``cq_store_syndrome.sv``, ``cq_ram_1r1w.sv``,
       ``cq_ram_1r2w.sv``
     - 24 window banks, crossbar by bank tag, scoreboard, block states, syndromes
   * - Window processor (four instances)
     - ``cq_window_proc.sv``, ``cq_proc_pkg.sv``, ``cq_proc_walk.sv``,
       ``cq_proc_issue.sv``, ``cq_proc_read.sv``, ``cq_proc_check.sv``,
       ``cq_proc_writeback.sv``, ``cq_fifo_ctrl.sv``
     - Layer walk, circulant issue, memory refresh, check node, write-back
   * - Chain and termination sequencer
     - ``cq_chain_seq.sv``, ``cq_seq_phase.sv``
     - Window flags, shift decision, flush, abort clear, swap hold, phases, barriers,
       credits, soft clear
   * - Commit and residual unit
     - ``cq_commit.sv``, ``cq_commit_walk.sv``
     - Captures, residual syndromes, row walk and folds, fold-owed bits, held banks,
       results in retire order
   * - Observable and frame unit
     - ``cq_obs_frame.sv``, ``cq_obs_flips.sv``
     - Flips, frames, feed-forward queue, record formation and queue
   * - Result DMA
     - ``cq_result_dma.sv``, ``cq_ram_1r1w.sv``
     - Record buffer, burst formation, AXI4 write master, ring tail, write errors
   * - Top
     - ``cq_top.sv``, ``cq_reset_sync.sv``, ``cq_pkg.sv``, ``cq_ram_size_check.sv``
     - Wiring, reset synchronizer, shared definitions, size check of the flop arrays

The connections follow the data. The ingest feeds the sequencer, which drives the store
(shift), the processors (phase starts and window flags) and the commit unit (retiring
round and drain pulses). The processors read and write the store, the commit unit reads
and folds the store, and the frame unit takes the commit unit's results. The result DMA
takes the frame unit's records and writes them to the ring. The tables feed every unit that
walks circulants, and the registers collect events from the ingest, the frame unit and the
sequencer, and drive the ring settings of the DMA. Every port is named ``source_destination_meaning``, and the
groups below use the names of ``cq_top.sv``.

Clock and reset
~~~~~~~~~~~~~~~

The block has one clock, ``clk``, and no clock gates. ``rst_n`` goes through
``cq_reset_sync``, two flops that clear at once when ``rst_n`` falls and release on the
second rising edge after it rises. Every unit receives the synchronized ``rst_n_sync``.
All control state has an active-low asynchronous reset. Storage arrays and data registers
are not reset, and each table below says which are. The datapath reads an unreset
register only after a valid flag, a first flag or a FRESH state has made its content
defined.

Syndrome ingest
---------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port group
     - Meaning and timing
   * - ``ingest_seq_head_valid``, ``ingest_seq_head``
     - Head of the round queue (a round or an abort marker), combinational from the queue,
       stable until popped
   * - ``seq_ingest_pop``
     - Pulse, only with a valid head, only in a shift cycle
   * - ``ingest_bin_bins``
     - Bins of the entry popped in the previous cycle (``cq_round_bins_t``), from the
       registered read port of the bin queue
   * - ``ingest_regs_event``
     - Registered event pulses (round accepted, gap, short, long, early first, dropped)
   * - ``seq_ingest_clear``
     - Soft clear from the sequencer (``cq_clear_t``)

A beat is registered at the port (``beat_valid_q``), decoded in the next cycle, and the
entries that it produces (at most a marker and a round) wait in two staging registers
(``stage_entry_q``) before the round queue. An entry is at the head in the third cycle
after the beat's handshake. ``s_axis_tready`` is high only out of reset, outside a clear,
and while the queue has room for the staged entries, two per registered beat, and two
more.

The first beat of a round sets its length from bit 18. Besides the beat index, the framing
keeps the soft flag (``round_soft_q``) and a flag for the last beat of that length
(``last_index_q``), which is set one beat ahead, so that the end of a round is decided from
registers. A hard round ends on its third beat. A soft round keeps its third beat in
``beat2_q`` and ends on its last bin beat, where its entry is formed from the registers, so
a soft round is also at the head in the third cycle after the handshake of its last beat.
The detection events come from the outcome bits of the first three beats only.

Each bin beat loads its bins into the assembly register (``bins_q``). The bin of variable
``v`` on side ``s`` is the low three bits of the nibble at bit
``s * SOFT_SIDE_BITS + 4v`` of the bin payload. The register is not copied into the
staging, because a soft round's entry leaves the staging before the register can change.
The entry is pushed at most two cycles after its last beat is decoded, the next bin beat
comes at least four beats later, and a clear that holds the entry takes no beat. Each push into the round queue also pushes the register into the bin queue
described in `Soft readout`_.

While ``seq_ingest_clear.active`` is high the ingest holds ``tready`` low, ignores a beat
registered just before, pushes nothing into the round queue and shows no head, so its
state stays as it was. In the flush cycle it empties the round queue and the staging
registers, drops the partly received round and closes the open experiment, with no marker
and no event. The experiment counter keeps its value, so the next first round takes the
next number, and a round without the first flag is dropped and counted.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Storage
     - Size
     - Bits
     - Reset
   * - Round queue (``cq_fifo_ctrl`` with ``cq_ram_1r1w``)
     - 16 x 200
     - 3,200
     - pointers only
   * - Bin queue (``cq_ram_1r1w_reg`` on the round queue's pointers)
     - 16 x 480
     - 7,680
     - read pointer copy only
   * - Staging entries
     - 2 x 200
     - 400
     - count only
   * - Previous syndromes, beats 0, 1 and 2
     - 160, 32, 64, 64
     - 320
     - no
   * - Bin assembly (``bins_q``)
     - 2 x 80 x 3
     - 480
     - no
   * - Framing, experiment and sequence state
     - flags and 16-bit counters
     - 
     - yes

Registers, tables and priors
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port group
     - Meaning and timing
   * - ``regs_core_ctrl``
     - Enable and fault-record enable levels, soft-clear pulse
   * - ``regs_cfg_req``, ``cfg_regs_rsp``
     - Table-space access held for the APB access phase, answered one cycle later, a
       partial write done as a read and a merged write
   * - ``regs_cfg_swap_req``
     - Pulse on a write of ``CTRL.swap_req``
   * - ``cfg_regs_status``
     - Swap pending and check busy levels, refused pulse, memory-3 flags of the active and
       the shadow bank, post-processor enable of the active bank
   * - ``cfg_seq_swap_pending``, ``seq_cfg_swap``
     - Validated swap waiting (level), swap now (pulse, registered in the sequencer)
   * - ``cfg_core_active``
     - Active bank, registered, changes only at the end of a swap cycle
   * - ``obs_cfg_row_req``, ``cfg_obs_row``
     - One observable row per request, data the next cycle
   * - ``seq_regs_window_empty``, ``seq_regs_slot_done``, ``seq_regs_slot_cycles``
     - Registered window-empty level, and a slot pulse with the cycles from the shift to the
       first cycle that the phase barriers allowed the next shift
   * - ``seq_regs_clear``
     - Soft clear from the sequencer, of which only the active level is read (clear busy)
   * - ``regs_dma_ring``, ``dma_regs_status``
     - Ring settings and pulses to the result DMA, and its tail, idle level and counts,
       described under the result DMA
   * - ``proc_store_var_req`` to ``cq_prior``, ``prior_proc_value``
     - Combinational class and prior for each processor's current read request

A table write is registered once more (``table_write_q``) and lands at the end of the
response cycle, because its decode fans out to every table flop. A write of CTRL with
``soft_clear`` set gives a one-cycle pulse in the next cycle (``ctrl_soft_clear_q``) unless
a clear is busy, and STATUS shows the clear busy from that pulse on. A ring setting write is
tested against ``STATUS.ring idle`` in its completing cycle, because a record can reach the
DMA between the decode and the completion. The counters add increments of up to 17 (the
DMA's dropped count) to their low half. The table check walks the shadow bank one entry a cycle, 100
cycles for both sides, and also counts the entries of each row (``check_count_q``), which
become active at the swap. It then bounds the slot time as Window processor (Worst-case slot
time) describes.

The walk also notes any valid entry with coupling 3 (``check_memory3_q``). Every coupling
index fits the field, so none is refused. A passing check copies the note into the shadow
bank's flag (``shadow_memory3_q``), and a swap exchanges it with the active flag
(``active_memory3_q``) in the same cycle as the tables. The active flag drives
``cfg_core_active.memory3`` straight from its flop and STATUS bit 5, and the shadow flag
drives STATUS bit 6. FEATURES is a constant formed from ``COUPLING`` and the ``FEATURE_*``
bit numbers of ``cq_pkg``, and a write to it completes without error and changes nothing.

Each bank also holds a soft prior table per side, eight 6-bit entries indexed by the bin.
The soft window matches address bits 15:6 against 0xC00 and takes bit 5 as the side and
bits 4:2 as the bin, so addresses from 0xC40 to 0xFFC decode to no entry, read 0 and drop
writes. A landed write changes one entry of the shadow table, and the swap exchanges the
two tables in the same cycle as the rest of the bank. The active table drives
``cfg_core_active.soft_prior`` straight from its flops.

``POST_CFG`` is held in the scalar settings of each bank (``cq_post_cfg_t``), so it is
written, read back, refused during a check and swapped exactly like ``NORM``. The active
settings drive ``cfg_core_active.post`` and STATUS bit 7 from their flops. The slot check
reads the shadow enable, which no write can change while the check runs or a swap is
pending.

The register block counts post-processed and unsolved sides in counters 11 and 12 from the
two-bit side fields of the frame unit's event, 0 to 2 per cycle. Counter 10 (largest slot
time) is not an event counter, so the generate loop of the event counters skips its index.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Storage
     - Size
     - Bits
     - Reset
   * - Circulant tables, shadow and active
     - 2 x 100 x 11
     - 2,200
     - yes
   * - Row counts, checked and active
     - 2 x 10 x 4
     - 80
     - yes
   * - Scalar settings (dimensions, norm, classes, priors, strengths, post-processor
       settings), two banks
     - 2 x 180
     - 360
     - yes
   * - Soft prior tables, shadow and active
     - 2 x 16 x 6
     - 192
     - yes
   * - Memory-3 flags, shadow and active, and the walk's note
     - 3
     - 3
     - yes
   * - Observable arrays (``cq_ram_1r1w``), two banks of five words
     - 10 x 32 x 32
     - 10,240
     - no, a reset written flag per row and word reads unwritten words as 0
   * - Observable row register
     - 160
     - 160
     - yes

Message and posterior store
---------------------------

Each of the 24 banks (side and window slot) has a posterior array with two write ports, a
channel array and a check-message array. Every request carries its bank tag
(``cq_bank_t``). Writes select their bank by tag. Reads take their address from the
processor that owns the bank in the current phase, and the processor selects the returned
data by tag. All reads are combinational.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port group
     - Meaning and timing
   * - ``proc_store_read_banks``
     - One bit per bank and processor, registered in the processor at its start pulse. The
       bank's variable and check-row read addresses come from the processor whose bit is
       set.
   * - ``proc_store_var_req``, ``store_proc_var_ready``, ``store_proc_var_data``
     - Read of one column block. Ready and data (state before the read, P and L of 16
       lanes) are combinational in the request cycle. An accepted read sets the pending
       bit and makes the block CURRENT. A read of a pending block is refused.
   * - ``proc_store_chan_write``
     - Write of L for a block, any cycle, in the processor's R1 stage
   * - ``proc_store_post_write``
     - Write-back of P, clears the pending bit. Even processors use write port 0, odd ones
       port 1.
   * - ``proc_store_cmsg_req``, ``store_proc_cmsg_data``
     - Read of one check row (FRESH flag and 16 compressed messages), combinational
   * - ``proc_store_cmsg_write``
     - Write of one check row, clears its FRESH flag
   * - ``proc_store_syn_req``, ``store_proc_syn_data``
     - Read of 16 syndrome bits of one row, combinational
   * - ``seq_store_shift``
     - Pulse one cycle after the shift decision with the new slot and events. Writes both
       sides' syndromes, sets the slot's blocks and rows FRESH, turns CURRENT blocks of
       other slots STALE.
   * - ``seq_store_clear``
     - Soft clear (``cq_clear_t``). Only ``flush`` is used, and it drops the kept FRESH
       mask.
   * - ``commit_store_capture_bank``, ``store_commit_capture_faults``
     - Combinational sign bits of one bank, 0 for FRESH blocks
   * - ``commit_store_syn_slot``, ``store_commit_syn``
     - Combinational syndromes of both sides of one slot
   * - ``commit_store_fold``
     - Three fold elements (``cq_syn_folds_t``) of one side and row. Element ``k - 1``
       XORs its 16-bit mask into the row of slot ``r + k``, and lands at the clock edge.
   * - ``commit_store_block_valid``, ``commit_store_block_slot``
     - Per side, variable (posterior and channel) reads of the named bank are refused while
       valid. Check-row and syndrome reads are not refused. The hold lasts through the
       capture cycle.

At its start pulse each processor claims the banks of the valid rounds that its phase can
read: positions ``3i`` to ``3i + 5`` (``2i`` to ``2i + 4`` in the reduced build), clipped to
the window, on its side of the phase. By the phase rule of :doc:`decoder` (Window, slots
and phases) no two processors claim one bank. The bank reads the column block and check row
of its owner's requests without looking at their valid bits or tags. The valid of a read
request settles late in its processor, and a path from it through every bank into the
other processors' read stages does not meet the clock. A read of an unclaimed bank would
return the wrong word, and the store and processor checkers flag it. Only valid positions are
claimed, because positions not yet filled after reset all carry slot 0.

A read is ready unless the block's pending bit is set or the bank is blocked. A write-back
is never forwarded into a read of the same cycle, because that path ran from one
processor's write-back through the crossbar into another processor's read stage. A read of
a pending word is therefore refused in the cycle of its write-back too, and is accepted
from the next cycle, when the array holds the new value. A read in a shift cycle counts as
before the shift, although the sequencer never lets the two meet.

The bank outputs, block states and row flags are indexed by the raw tag bits and padded to
whole address ranges, and ``cq_ram_1r1w`` and ``cq_ram_1r2w`` read zero past their last
word, so no read passes the end of an array.

The three elements of a fold name three different slots, so each syndrome row takes at
most one of them in a cycle. A row XORs the mask of the element that names it, and the
sequencer never shifts into a slot that a fold names in the same cycle.

The capture mask of FRESH blocks has one exception. At every shift the store keeps the
FRESH masks of both sides of the slot being refilled (``retired_fresh_q``), and a capture
of either side of that slot uses the kept mask. This is what lets a capture of the retired
round follow the shift that reuses its slot, which is the X capture of a memory-2 bank and
both captures of a memory-3 bank. The mask is kept until the next shift. That shift cannot
come before both captures, because the commit unit's ``commit_seq_shift_ready`` needs the
newest descriptor's Z capture (memory-2 bank) or syndrome copy (memory-3 bank), so the
retired round has left its engine by then. The flush of a soft clear drops the mask,
because the clear cancels every capture still owed.

The store checker follows each read of the retired round that is still owed its write-back
when the slot is refilled. Such a write-back must land while the commit unit holds that
side's bank, and not in the last cycle of the hold, which is the capture cycle. No channel
word of a held bank is written, and a posterior write whose read followed the shift waits
for the end of the hold. These rules apply to side Z exactly as to side X.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Storage
     - Size
     - Bits
     - Reset
   * - Posterior arrays (``cq_ram_1r2w``)
     - 24 x 15 x 112
     - 40,320
     - no
   * - Channel arrays (``cq_ram_1r1w``)
     - 24 x 15 x 96
     - 34,560
     - no
   * - Check-message arrays (``cq_ram_1r1w``)
     - 24 x 5 x 368
     - 44,160
     - no
   * - Syndromes
     - 2 x 12 x 5 x 16
     - 1,920
     - no
   * - Pending scoreboard
     - 24 x 15
     - 360
     - yes, to 0
   * - Block states
     - 24 x 15 x 2
     - 720
     - yes, to FRESH
   * - Check-row FRESH flags
     - 24 x 5
     - 120
     - yes, to 1
   * - Kept FRESH mask, slot and valid
     - 30 + 4 + 1
     - 35
     - yes

Window processor
----------------

``cq_window_proc`` is parameterized by ``PROC_INDEX``. Its own groups to the sequencer and
commit unit are these.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port group
     - Meaning and timing
   * - ``seq_proc_ctrl``
     - Start pulse, phase, and the window flags of every position, stable from a shift to
       the next
   * - ``proc_seq_status``
     - ``issued`` pulse once per started phase, ``drained`` pulse once per started phase,
       in phase order
   * - ``commit_proc_fold_hold``
     - Level per side and slot. A layer's finish waits while it is set for the layer's
       check bank (see Hazards)
   * - ``bin_proc_prior``
     - Soft priors of the requested block in variable order, combinational in the request
       cycle, from the bin buffer. Only processor 0 builds the soft prior path
       (``SOFT_PRIORS``), and the top ties the input to 0 for the others

The processor's store groups are listed under the store.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Stage
     - Cycle
     - Work
   * - walk
     - ahead
     - Evaluates one candidate layer a cycle in the phase's row and offset order, keeps the
       live ones, marks the words that the next layer in walk order also reads and the
       entries whose word the previous layer also uses, ranks each entry for write-back, and
       queues up to two layers (``queue_q`` on ``cq_fifo_ctrl`` pointers) behind a found-layer
       register. The previous layer is the found one when it leaves in the same cycle, so the
       dependencies are registered with the found layer and its words.
   * - issue
     - I
     - ``choice_q`` drives the block request. The store answers in the same cycle. The
       block is rotated onto the check lanes, or replaced by the prior when FRESH, and the
       prior is scaled by ``8 - g`` for the refresh. The soft priors of a soft measurement
       block are rotated the same way into a register of their own (``soft_prior_r1_q``),
       in processor 0 only. The r1 registers load on every request, and ``valid_r1_q`` only
       on acceptance.
   * - r1
     - I + 1
     - Requests the check-message row from the r1 tag. A STALE block forms the new channel
       term and ``P - L`` apart, a FRESH block passes its prior the same way, and a CURRENT
       block passes ``P``. A FRESH soft measurement block passes its soft priors with
       ``P - L = 0``, and a STALE one passes ``P`` like a CURRENT block. For the old message each lane registers its sign, both minima
       (0 when the row is FRESH) and whether the entry is the row's index. With the last
       entry of a layer it decides whether the layer finishes with that entry, which it does
       when no earlier finish waits and ``commit_proc_fold_hold`` is clear for the check
       bank.
   * - r2
     - I + 2
     - Selects the old message's minimum, adds ``P - L``, the new channel term and
       ``-c2v_old`` with one saturation, writes L back for FRESH and refreshed STALE blocks,
       forms magnitude and sign, writes the edge buffer and notes the edge slot of the
       entry's rank for write-back. With the last entry of a finishing layer the syndrome
       row is read. A last entry that does not finish puts its layer in the finish queue.
   * - r3
     - I + 3
     - Registers the magnitude, sign and syndrome bits (``mag_r3_q``, ``sign_r3_q``,
       ``syndrome_r3_q``) and updates the layer's accumulator. With the last entry of a
       finishing layer the parity is completed, the minima are scaled through a registered
       16-entry table built from the normalization factor (``scaled_q``), and write-back is
       told that the layer is ready.
   * - finish
     - F to F + 2
     - The oldest layer of the finish queue leaves it in the first cycle F in which the
       hold of its check bank is clear. Its syndrome row is read in F + 1. In F + 2 its
       accumulator takes the syndrome bits into the parity and scales both minima
       (``read_check_finish``), and write-back is told that the layer is ready. Two queued
       layers can leave in consecutive cycles. The queue holds two layers in registers on
       ``cq_fifo_ctrl`` pointers.
   * - write-back
     - I + 4 on
     - The message row is written with the first posterior. One posterior per cycle in
       rank order, ``P = sat7(v2c + c2v_new)``, rotated back. The slot, sideband and
       ``v2c`` of each write-back are looked up a cycle ahead. Each lane forms the sums
       with both minima of both accumulators, and the entry and the accumulator select
       pick among them last.

The r3 stage makes no store access, so the issue barrier waits for r1 and r2 of every read.
It also waits until the finish queue is empty and no queued layer is reading its syndrome.
For the layers on the check round at position 11 it also waits for the message-row write,
which comes with the layer's first write-back (see Hazards).

Issue chooses the lowest entry not yet issued, preferring entries with no dependency or
whose dependency is already written back. The circulant, bank slot and
strength of every entry of the current and the next layer are looked up ahead, and the
choice selects among them one-hot. The next choice is prepared both for an accepted and for
a refused read, so the store's ready only selects between two registered values.

Every index into a table row, an entry list or the window is padded to a whole range, so
that no read passes the end of an array. Padded rows and entries read as empty, and
positions past the window read as empty rounds.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Storage, per processor
     - Size
     - Bits
     - Reset
   * - Edge buffer of ``v2c`` (``cq_ram_1r1w``)
     - 14 x 112
     - 1,568
     - no
   * - Edge sideband (entry, bank, block, shift)
     - 14 x 17
     - 238
     - no
   * - Check-node accumulators
     - 2 x 16 x 23
     - 736
     - no
   * - Scaled magnitudes of the normalization factor (``scaled_q``)
     - 16 x 4
     - 64
     - yes
   * - R1 data (P, L, scaled prior)
     - 112 + 96 + 10
     - 218
     - no
   * - R1 strength, one copy per lane
     - 16 x 4
     - 64
     - yes
   * - R1 soft priors, processor 0 only
     - 16 x 6
     - 96
     - no
   * - R2 data (``P - L``, new channel term, ``c2v_old`` as sign, both minima and choice)
     - 128 + 96 + 160
     - 384
     - no
   * - R3 data (magnitude, sign, syndrome bits)
     - 64 + 16 + 16
     - 96
     - no
   * - Write-back ``v2c`` looked up a cycle ahead
     - 112
     - 112
     - no
   * - Claimed banks
     - 24
     - 24
     - yes, to 0
   * - Write-back slot map
     - 2 x 10 x 4
     - 80
     - no
   * - Finish queue and finish stages (``cq_layer_ready_t``)
     - 4 x 15
     - 60
     - yes
   * - Syndrome bits of a queued finish
     - 16
     - 16
     - no
   * - Walk queue, choice, edge free mask, counters
     - 
     - 
     - yes

The edge buffer has 14 entries, fewer than two layers of ten. A slot is taken at issue and
freed in the cycle that write-back reads it. Back-to-back layers of ten hold at most 13
slots when the next read asks for one, because the first write-back comes four cycles after
the previous layer's last read. A layer that opens while the layer two before it still has
three write-backs left finds 13 slots held as well, so no read waits for room.

A layer whose finish waits keeps its words in the buffer until its write-back. The next
layer therefore reads only as many circulants as slots are free (four behind a layer of
ten), and the layer after that waits for the held layer's accumulator. The table check's
slot bound takes the depth from ``EDGE_DEPTH`` in ``cq_proc_pkg``. The largest memory-3 code
runs at 306 cycles a slot with 14 entries, so the buffer was not grown.

The scaled magnitudes are registered because the path from the normalization factor through
the table into an accumulator missed the clock once the finish update was added. The factor
changes only at a swap, when no layer is in flight. The registers are derived from the
normalization table and hold 256 bits in the four processors, which the storage table of
:doc:`decoder` counts with the tables.

Hazards
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Hazard
     - Handling
   * - Read after write, same or other processor
     - The store refuses a read of a pending word until the cycle after its write-back.
       Nothing is forwarded. The read-to-write latency is four cycles: a layer whose last
       read is in cycle I writes its first word back in cycle I + 4, and a read of that
       word can follow in cycle I + 5.
   * - Accumulator reuse
     - A layer uses the accumulator of the layer two before it. Its first read waits
       until the write-back of that layer has started and has at most three write-backs
       left (``ACC_REUSE_LEFT``). A layer whose write-back is still queued behind another
       layer's does not release its accumulator, however few entries it has. The
       r3 update, three cycles after the read, lands after the last write-back has read
       the accumulator. The checker asserts that an update and a write-back never meet on
       one accumulator.
   * - Edge buffer room
     - A read waits while no edge slot is free. Write-back frees a slot in the cycle it
       reads it.
   * - Fold hold
     - A layer's finish waits while ``commit_proc_fold_hold`` is set for its check bank,
       and every later layer's finish waits behind it, so layers finish and are written
       back in layer order. Reads and check-node updates do not wait. The finish queue
       holds two layers, because the layer after the second needs the first one's
       accumulator. The hold is looked at in the cycle before the syndrome read, so a fold
       written in the cycle that the hold falls is read. The checker asserts that no
       syndrome read meets a hold in that cycle or the one before.
   * - Capture interlock
     - Variable reads of a bank named by ``commit_store_block_*`` are refused. This holds the
       new round's X bank at position 0 until the retired round's X capture, and with a
       memory-3 bank its Z bank until the Z capture as well. The capture reads only
       posterior signs, so check-row and syndrome reads of the new round go ahead.
   * - Issue barrier at the oldest position
     - ``issued`` waits until every layer opened on the check round at position 11 has
       written its message row. A shift right after the barrier sets that slot's rows
       FRESH, and a later message write would clear the flag of the new round.
   * - Finish across a shift
     - ``issued`` waits until every finish of the phase has read its syndrome. A shift
       raises the hold for the next slot on the same check banks, and a finish of the old
       slot that waited for it would wait for a walk that needs this processor's own
       drain.

Schedule as built
~~~~~~~~~~~~~~~~~

The processor issues one circulant per cycle. The first write-back of a layer lands four
cycles after the layer's last read, in rank 0, and a read of that word can follow in the
next cycle. Write-back of a layer takes one cycle per live entry and starts as soon as the
previous layer's write-back ends, so the reads of one layer overlap the write-back of the
one before. A layer runs without a stall when at least four of its entries are unshared
with the previous layer, so that they fill the cycles before the first shared word is
written, and the previous layer writes the shared words back first. A layer with ``u``
unshared entries (``u`` below four) stalls ``4 - u`` cycles before its first shared read
when the previous layer's write-back starts four cycles after its last read, and longer
when that write-back waits behind a longer layer before it.
A read of the word that a layer of ten writes back last can follow 14 cycles after that
layer's last read.

The processor chooses the write-back order itself. Write-back rank puts first the words
that the next layer in walk order reads (the same row at the next offset, or the next row at
the first offset), whether or not that layer turns out live. Within each group the rank is
by coupling index and then column block. The coupling order is ascending (0 to 3), and
descending when the next layer of the walk sits at a higher position (offset 0 of either
phase in the shipped build). The last layer of a phase marks no words and orders its
couplings as if the walk went on at its first offset. Issue takes the lowest entry whose
word is written back, so the entry order of a row still moves the slot time by a few
cycles. The walk and the table check's slot-time bound both take this order and rank from
the ``writeback_order`` and ``writeback_rank`` functions of ``cq_pkg``.

``make test`` measures the largest slot time, which must stay within 320 cycles. The
figures below were measured with the r3 stage and the write-back order above:

.. list-table::
   :header-rows: 1

   * - Tables
     - Tests
     - Largest slot time
   * - largest code, reference order and reversed order
     - ``top_continuous``, ``top_shared_columns``
     - 306 cycles
   * - ten random codes at the largest limits, reference order
     - ``top_random_02`` to ``top_random_20``, even numbers
     - 306 to 307 cycles
   * - ten random codes at the largest limits, shuffled rows
     - ``top_random_01`` to ``top_random_19``, odd numbers
     - 307 to 319 cycles
   * - largest memory-3 code, at the nominal rate and with a backlog
     - ``top_m3_nominal``, ``top_m3_backlog``
     - 306 cycles

The shuffled code of ``top_random_19`` comes within one cycle of the limit.

A waiting finish costs nothing when its hold falls before the layer would finish anyway.
Otherwise the next layer reads into the free edge slots, and the processor then stalls until
the hold falls and the finish has taken two more cycles. In the shipped build only
processor 3 owns fold targets. Its phase A layers work side Z, whose hold falls first, and
its phase B layers start long after both holds have fallen, so the largest memory-3 code
keeps the slot time of the largest code.

The issue stalls in these cases:

* the store refuses the read (pending word, also in the cycle of its write-back, or a blocked bank),
* no edge slot is free,
* at the first read of a layer, the accumulator is not free, which holds the layer two after
  a waiting finish until that finish's write-back has started,
* the walk has not yet queued a live layer.

A start pulse comes one cycle after the shift or the phase B start decision, and the first
read follows four cycles after the start pulse. ``issued`` comes two cycles after the last
read of the phase, later if a layer at position 11 has not yet written its message.
Between the last read of one phase and the first read of the next on the slowest
processor there are therefore at least six idle cycles.

Phase latency
~~~~~~~~~~~~~

The processor checker asserts two latencies on every phase, and the chain proofs of the
reduced build assume them. ``issued`` comes at most ``PROC_ISSUE_LIMIT`` cycles after the
start pulse, and ``drained`` at most ``PROC_DRAIN_LIMIT`` cycles after ``issued`` or the
previous ``drained``.

At ``issued`` every read has passed r2 and every finish has read its syndrome. Each edge
that is not yet written back holds an edge slot, each layer left is ready within a cycle,
and write-back takes one edge a cycle without a stall. ``drained`` therefore comes at most
``EDGE_DEPTH`` cycles after ``issued``. The unit test reaches this bound with two held
layers of seven entries that are read in full before their hold falls.

A waiting finish delays the rest of the phase by at most the time until its hold falls, plus
the two cycles of the syndrome read and the update. The hold of a side falls once the commit
unit has walked that side of the retiring round. The captures come at most three cycles
after the later phase B drain of the two processors they wait for, and that drain comes at
most ``PROC_DRAIN_LIMIT`` cycles after an ``issued`` that precedes the shift, so at most
``PROC_DRAIN_LIMIT - 2`` cycles after the start pulse. The Z walk then starts, the X walk
follows it by ``BLOCK_ROWS`` cycles, and a side's hold falls ``BLOCK_ROWS + 4`` cycles after
its walk starts. The X hold is therefore clear at most ``PROC_DRAIN_LIMIT +
2 x BLOCK_ROWS + 5`` cycles after the start pulse, and the Z hold ``BLOCK_ROWS`` cycles
earlier.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Part
     - Shipped
     - Reduced
   * - ``PROC_DRAIN_LIMIT``, the edge buffer depth
     - 14
     - 8
   * - X hold clear after the start pulse, at most
     - 29
     - 17
   * - Phase apart from the commit unit's waits, the terms of Soft clear: start pulse to
       the first read, reads, waits of later layers for write-back, the first layer's wait
       for the other side, walk stalls, ``issued`` after the last read
     - 375
     - 
   * - Syndrome read and update of the held finish
     - 2
     - 
   * - After the X hold is clear, processor 0: the held first layer, the second layer
       read behind it, and two layers of four that each wait for the words of the one
       before
     - 
     - 22
   * - After the Z hold is clear, processor 1: the same, and the message row of its last
       layer at the oldest position
     - 
     - 24
   * - ``PROC_ISSUE_LIMIT``
     - 406 (375 + 29 + 2)
     - 39 (17 + 22 and 15 + 24)

The reduced figure counts the layers of that build, at most four of four entries in a
phase. Its first two layers can be read before a hold falls, because the edge buffer holds
both, and a held finish of a later layer leaves less work behind it. Like the release 1.0
figure of 33 cycles, it is a count of the worst case of that build rather than a sum of
independent terms, and the reduced-build tests check it on every phase. The shipped figure
adds the hold to the sum that bounds a phase from any start.

Worst-case slot time
~~~~~~~~~~~~~~~~~~~~

The slot time that the counter reports runs from a shift to the first cycle that the
barriers allow the next one. Each phase lasts as long as its slowest processor. A phase of
one processor takes 7 cycles for the start pulse, the first read and ``issued``, one cycle
for each of its ``N`` reads, and the stalls of its layers. Below, ``R`` is the
read-to-write latency of Schedule as built (4 in the shipped build), ``L`` is a layer, ``P``
the live layer before it in the walk and ``Q`` the one before ``P``, ``n`` is a layer's
number of live entries, and ``u`` is the number of entries of ``L`` whose word ``P`` does not
use.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Stall of ``L``
     - Cycles at most
     - Cause
   * - Shared words of ``P``
     - ``W = max(0, R - u)``
     - ``P`` writes the words that ``L`` reads first, so ``L`` reads its ``u`` unshared
       entries while it waits for the first of them. When a layer without live entries lies
       between ``P`` and ``L``, ``P`` has ranked the words of that layer first, and the shared
       words can come last: ``max(0, R + n(P) - n(L))``.
   * - Write-back backlog of ``P``
     - ``B(P)``, with ``B(L) = max(0, n(P) - n(L) - W)``
     - ``L`` uses the accumulator of ``Q`` and waits until ``Q`` has three write-backs
       left, which is late when ``P`` has fewer entries than ``Q``.
   * - Words of ``Q``
     - ``C``, at most 3 (``ACC_REUSE_LEFT``)
     - ``L`` can start while ``Q`` still writes its last three words, and issue stays on
       the lowest entry, which the store refuses. ``Q`` writes one word a cycle in rank
       order, and the first read of ``L`` comes at least ``max(n(P), n(Q)) - 3`` cycles
       after the first of them. Only the first three reads of ``L`` can meet a word not yet
       written, and they take the lowest entries that do not depend on ``P``. A read ``i``
       (0 to 2) of the word of rank ``r`` in ``Q`` waits ``r + 4 - max(n(P), n(Q)) - i``
       cycles when that is above 0.
   * - End of phase A, processor 3
     - ``3 + B`` of its last layer
     - ``issued`` waits for the message row of the layer at position 11, which is written
       with the first write-back, ``R`` cycles after the last read.

Processor 3 is bounded over its own live entries, which leave out the entries that reach
past position 11, and processors 0 to 2 over every entry. The table check computes exactly
this bound and refuses the bank above 320 cycles. :doc:`interface` (Table swap, Slot-time
bound) states it for software. The check runs after the entry walk passes, one layer a
cycle (``cq_cfg_slot_check``), over the 15 layers of each of eight walks (two sides, two
phases, every entry or those of processor 3), in six stages: the walk's two previous live
layers and the table rows of the layer, of those two and of the layer after the older one,
the word comparisons and write-back keys, the counts, ranks and first three reads, the three
stalls, the sums, and the compare of each walk's figure with the largest of its phase. The
rows are registered ahead of the comparisons, because the side select fans out to every word
of them. The figure is registered before the compare because the sum and the compare do not
fit in one clock cycle together. The bound is known 126 cycles after
the start of the layer walk, so the check takes about 230 cycles.

The bound rests on three points that are argued here and checked by simulation, not
proven. A stall of one layer delays every later read by at most as much, because every
constraint of the schedule is a latest-of-several-times rule. The neighbours' write-backs of
the previous phase land before the layers that read them. Slots at an experiment boundary,
where rounds are empty or belong to another experiment, read fewer entries and are not
bounded separately. A cycle model of the schedule, which is not part of the project, gives
the slot counter of every table below exactly, and stayed at or below the bound on 1,400
random tables of 0 to 10 entries a row in random order.

.. list-table::
   :header-rows: 1

   * - Table
     - Test
     - Measured slot time
     - Bound
   * - largest code
     - ``top_continuous``
     - 306 cycles
     - 306 cycles
   * - random codes, reference order
     - ``top_random_02`` to ``top_random_20``, even numbers
     - 306 to 307 cycles
     - 306 to 307 cycles
   * - random codes, shuffled rows
     - ``top_random_01`` to ``top_random_19``, odd numbers
     - 307 to 319 cycles
     - 307 to 319 cycles
   * - worst accepted table found
     - ``top_slot_accepted``
     - 320 cycles
     - 320 cycles
   * - table just over the bound
     - ``top_slot_refused``
     - refused
     - 321 cycles
   * - worst table found before the rule
     - ``top_slot_worst``
     - refused (332 cycles when accepted)
     - 336 cycles

With the rule, no accepted table takes longer than 320 cycles a slot by the bound above.
The worst accepted table comes from a search over tables of 48 circulants a side that
maximizes the cycle model's slot time under the bound. ``dv/scripts/cq_codes.py
--slot-accepted`` writes it (``slot_accepted.apb``), and ``--slot-refused`` writes the same
rows with one change that puts the bound at 321 cycles (``slot_refused.apb``). Both use the
same rows on both sides, so that phase A and phase B reach their longest time on the same
slot. ``--worst`` writes the slowest table found before the rule
(``slot_worst.apb``), which the check now refuses.

Memory-3 banks
^^^^^^^^^^^^^^

A memory-2 bank is bounded exactly as above. For a memory-3 bank the check adds three
waits per walk, which :doc:`interface` (Slot-time bound) states as formulas. Each is an
upper bound, taken from the timing below, and each delays every later read of its
processor by at most its own length, as the stalls above do.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Wait
     - Timing it rests on
   * - Barrier wait
     - The first layer of a phase can read words that a neighbour's last layer ``N`` of the
       previous phase still writes back. ``N`` writes its word of rank ``r`` at
       ``t + R + B(N) + r``, where ``t`` is its last read, and the layer before it writes
       earlier. The first read of the next phase comes at least ``t + 7`` (``issued`` two
       cycles after the last read, the start pulse, and the first read four cycles later),
       also across the shift. Reads of the first layer come in table order, and reads
       after it are taken to meet the last word of ``N``.
   * - Capture hold
     - Processor 0 reads the new round's X bank (Z bank in phase B) only after the retired
       round's capture. Processors 2 and 3 drain phase B within ``PROC_DRAIN_LIMIT`` of their
       ``issued``, which comes no later than the shift. The registered drain pulse and the
       descriptor's drained flag lead to the Z capture, and the X capture follows a cycle
       later, so a read of the held bank is possible ``PROC_DRAIN_LIMIT + 4`` cycles after
       the shift at the latest.
   * - Fold hold
     - Processor 3's layers finish only after the retired round's walk of their side. The
       Z walk starts with the Z capture and issues one row a cycle through four stages, and
       the fold hold falls the cycle after its last row. The X walk issues its rows right
       after those of the Z walk. The hold is low by ``PROC_DRAIN_LIMIT + 11`` cycles after
       the shift for side Z and five cycles later for side X. A layer finishes at the
       earliest two cycles after its last read, so the first layer, read from five cycles
       after the shift, finishes at ``n1 + 6``.
       While its finish waits, the next reads go on until they need an edge slot, a word
       or the accumulator of the held layer, and the earliest of these (the slack) is taken
       off the wait. The edge buffer depth is read from ``cq_proc_pkg`` (14 words).

Each wait gives the latest time at which one read or finish of the walk may come, and
issue is in order, so a walk is delayed by the largest of its waits rather than by their
sum. The phase B holds can matter only when phase A is shorter than they are, so they set a
floor under phase A instead of adding to phase B.

The memory-3 terms are formed in ``cq_cfg_slot_memory3``. It registers each position as it
leaves the second stage of the walk and records the first two and the last two live layers
of each walk and the reads before its first layer at offset 0. From the last stage it keeps
each walk's figure and final backlog. At the end of the walks a pair pass takes 24 steps,
three for each walk in walk order, one a cycle through six stages:

#. the rows of the reading layer, of the neighbour's two layers and of the layer after them,
#. the neighbour's write-back ranks and the shared words,
#. one candidate for each read of the first layer, and the parts of the walk's hold,
#. the latest of the candidates, and the hold of the walk,
#. the wait of the pair and the largest wait of the walk's pairs,
#. the walk's total and its floor.

Because the ranks of one layer differ, the latest rank that a read meets is taken from a
mask of the ranks met rather than by comparing them. Two running maxima, one for each phase,
take the walk totals, and the bound is compared with the budget a cycle after the last walk.
The pass starts two cycles before the sum of the last walk is known, because the first pair
that reads the last walk comes eight steps in. A memory-3 bank therefore takes 29 cycles
longer to check than a memory-2 bank (155 cycles from the start pulse of the layer walk to
the result, against 126).

Post-processor banks
^^^^^^^^^^^^^^^^^^^^

A bank that enables the post-processor is bounded by ``max(A + R, D) + max(B, F)``, with
``A`` and ``B`` the phase figures of either bank kind, ``D`` = ``POST_D_LIMIT`` (86 cycles,
46 in the reduced build), ``F`` = ``POST_RELEASE_SHIFT_CYCLES`` (19 cycles, 13 in the
reduced build) and ``R`` = ``POST_PHASE_A_WAIT`` of ``cq_cfg_slot_pkg`` (0, and
``PROC_DRAIN_LIMIT + POST_D_WALK_CYCLES`` in the reduced build). Each term comes from a wait
on the commit unit's correction walk (Post-processor, Timing constants):

* Phase B finishes on a correction target wait for its folds, which land by ``D`` after the
  shift, or in the reduced build by ``R`` after the end of phase A.
* The next shift waits for the pop of the retired round, which follows its correction walks,
  and then for the next round's syndrome copy and Z capture. A released walk ends at most
  ``POST_D_WALK_CYCLES`` cycles after the phase-A barrier or at ``D``, whichever is later,
  and the shift can follow five cycles after it. The slot therefore takes at most
  ``max(A, D) + F``.

The previous rule, ``max(A + R, D) + B``, missed the second wait for a phase B figure under
``F``. ``bound_over`` compares the bound without another adder. With the budget ``K`` it is
over when ``A + B > K - R``, ``A > K - R - F``, ``B > K - D`` or ``D + F > K``, four compares
with constants beside the present sum, so a bank takes the same number of check cycles with
the enable set or clear. The largest codes have phase A figures of 156 to 162 cycles, above
``D``, and phase B figures far above ``F``, so the enable leaves their bounds unchanged
(``dv/scripts/cq_slot_tables.py --bound`` on ``slot_accepted.apb``,
``slot_m3_accepted.apb`` and ``largest_m3.apb`` with a ``POST_CFG`` write added). The
script reads a ``POST_CFG`` write in a bank load and applies the same terms, for the shipped
build only.

Two banks have their bound set by ``F``. ``slot_post_short.apb`` has one block row with an H0
and an H2 entry a side, and its phase B figure of 18 cycles is raised to 19, which gives a
bound of 104 cycles where the previous rule gave 103 (``top_post_short_phase_b``).
``reduced_post_short.apb`` has one H0 entry a side in the reduced build, and its phase B
figure of 12 cycles is raised to 13 (``top_post_reduced_short_phase_b``). Both tests compare
the largest slot time with the model's bound.

.. list-table::
   :header-rows: 1

   * - Table
     - Test
     - Measured slot time
     - Bound
   * - largest memory-3 code (``largest_m3.apb``)
     - ``top_m3_backlog``
     - 306 cycles
     - 309 cycles
   * - memory-3 table at the bound
     - ``top_slot_m3_accepted``
     - 316 cycles
     - 320 cycles
   * - memory-3 table just over the bound
     - ``top_slot_m3_refused``
     - refused
     - 321 cycles
   * - random memory-3 codes ``random_m3_07``, ``_09``, ``_11``, ``_13``, ``_15``
     - ``top_m3_random_07`` and the others of the same number
     - 308 to 312 cycles
     - 312 to 317 cycles
   * - random memory-3 codes ``random_m3_01`` to ``random_m3_20``
     - not all measured here
     - 
     - 308 to 318 cycles

Twelve more memory-3 tables from a fixed-seed random draw, full and sparse, were run once
through the test of ``top_slot_accepted`` with the table as its code. They measured 190 to
309 cycles against bounds of 224 to 311 cycles, and three of them measured above the figure
that the memory-2 rules alone give. These tables are not in the test list. The script below
and the check gave the same bound for each of the 63 tables of ``dv/tests/cases`` that were
written for the shipped build at the time, in a simulation of ``cq_cfg_slot_check`` alone.
``largest_m3_no_h0.apb``, added later, was not run through that comparison.

``dv/scripts/cq_slot_tables.py --bound FILE`` prints the bound of a bank load, and
``--write`` writes the two memory-3 tables (``slot_m3_accepted.apb`` and
``slot_m3_refused.apb``). They are found by a fixed-seed search from the rows of
``slot_accepted.apb`` with two entries moved to coupling 3. The table just over the bound
has two entries of block row 0 exchanged, and its memory-2 figure alone (318 cycles) would
pass.

Chain and termination sequencer
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port group
     - Meaning and timing
   * - ``seq_commit_retire_push``, ``seq_commit_retire``
     - Pulse one cycle after every shift with the round now at position 11, valid or not,
       and its ``fold_live_1`` to ``fold_live_3`` flags from the flags after the shift
   * - ``seq_commit_drain_z``, ``seq_commit_drain_x``
     - Registered pulses, one of each per slot, whether or not the round at position 11 is
       valid, at the capture points of the active bank kind
   * - ``cfg_seq_memory3``
     - The active bank is a memory-3 bank (``cfg_core_active.memory3``)
   * - ``commit_seq_shift_ready``, ``commit_seq_idle``
     - Levels from the commit unit
   * - ``obs_seq_ff_taken``, ``obs_seq_records_taken``, ``obs_seq_idle``
     - Credit returns per transfer and per result's last record, and the frame unit's idle
       level
   * - ``obs_seq_ff_valid``
     - The feed-forward port's ``ff_valid``, read only in the flush cycle of a soft clear
   * - ``regs_seq_ctrl``
     - ``CTRL.enable`` level and the ``CTRL.soft_clear`` pulse
   * - ``seq_core_clear``
     - Soft clear to the ingest, commit unit, frame unit and result DMA (``cq_clear_t``):
       ``active`` from the request cycle to the end of the clear, ``flush`` for one cycle
   * - ``dma_seq_busy``
     - Level from the result DMA, high while issued bursts still owe beats or responses

Each position holds occupied, valid, first, final, soft and abort flags with the cause,
experiment, sequence number and slot (``window_q``). ``cq_seq_phase`` holds the slot stage
(``stage_q``, A after a shift and B after the phase B start), the current phase, one
issue-wait bit per processor, one drain-wait bit per processor and phase, and the Z
capture owed (``z_due_q``). The drain pulses of a processor are counted against its older
open phase first.

A phase B start needs every processor's ``issued`` of phase A, every drain of the previous
phase B, and no Z capture owed. A shift needs all of these:

* ``CTRL.enable`` set, and no soft clear requested or running,
* stage B, every processor's ``issued`` of phase B, and every drain of phase A,
* no Z capture owed (memory-2 bank only),
* ``commit_seq_shift_ready``,
* output credits when the round at position 10 is valid (and not cleared by an entering
  marker) or is a marker, one feed-forward credit out of 4 and five record credits out of
  16,
* something to shift in, which is a head that may enter or a flush shift.

``issued`` pulses of the deciding cycle count, so a shift can follow the last processor's
pulse in the same cycle. With a memory-2 bank the Z capture owed is set by the drain that
triggers the Z capture when the round at position 11 is valid, and it holds the next shift
until the commit unit shows ``commit_seq_shift_ready``. A memory-3 bank never sets it, so
its shift waits for no capture. The commit unit holds the retired Z bank in the store
instead.

``fold_live_k`` is set when the round at position ``11 - k`` after the shift is valid and
no round at positions ``11 - k`` to 10 is a first round. The soft flag of the store shift
is taken from position 0 of the window, which the shift has just loaded.

A flush starts when a final round or a marker enters and ends when any other round
enters. While flushing, and while no head may enter, the sequencer shifts an empty round
once ``timer_q`` has reached 320, provided that the registered window flag
(``window_empty_q``) shows a valid round or a marker somewhere in the window. The flag lags
a shift by two cycles, which the 320-cycle interval hides. The timer restarts at 1 with
every shift and saturates.

When a marker is at the head, it enters only when the experiment comparison of every
position (``head_match_q``), made one cycle earlier, is current, so a marker waits at least
one cycle after becoming the head or after any shift. At its shift every position 1 to 11
after the shift whose round belongs to the marker's experiment loses its valid flag.

A first round at the head is held while a validated swap is pending and not yet done
(``head_held``). A held head does not count as waiting, so a flush goes on. The swap fires
when no position holds a valid round or a marker, the commit and frame units are idle, and
``cq_seq_phase`` is in stage B with every started phase issued and drained
(``phase_seq_settled``). The last condition keeps the bank kind, and with it the capture
rule, fixed for every drain of a slot, so each slot gives exactly one Z and one X pulse.
The commit unit's wait for the retired round normally outlasts the drains of the empty
slot behind it, so the condition rarely delays a swap.
``seq_cfg_swap`` follows one cycle later, in the cycle that the round may enter, and the
active bank changes at the end of that cycle, before the processors' start pulse.
``swap_done_q`` keeps the round free to enter and clears when a first round enters or at a
soft clear's flush. A soft-clear request in the cycle of ``seq_cfg_swap`` masks the pulse,
so the banks do not swap and the swap stays pending.

The drain pulses are derived from the processors' ``drained`` pulses as follows. Each
pulse is registered, so it reaches the commit unit one cycle after the drain.

.. list-table::
   :header-rows: 1

   * - Bank
     - Build
     - Z capture
     - X capture
   * - memory 2
     - shipped (``MEM2_Z_AFTER_A``)
     - processor 3's ``drained`` of phase A
     - processor 3's ``drained`` of phase B
   * - memory 2
     - reduced
     - every processor's ``drained`` of phase B
     - the same cycle as Z
   * - memory 3
     - both
     - the later ``drained`` of phase B of processors ``CAPTURE_PROC_FIRST`` and
       ``NUM_PROC - 1`` (2 and 3 shipped, 0 and 1 reduced)
     - the same cycle as Z

With a memory-2 bank only processor 3 of the shipped build writes variables at position
11, so the Z capture comes a phase early and the X capture can follow the next shift. In
the reduced build the span does not exceed the memory, so processor 0 also writes position
3. With a memory-3 bank processor 2 also reaches position 11 through H3. It works the other
side from processor 3 in each phase, so each side of the retired round is written by both
processors in the slot, and a processor's drains come in phase order. Both captures
therefore wait for the phase B drains of both processors, and they usually follow the
shift. In the reduced build this is its memory-2 rule.

Soft clear
~~~~~~~~~~

The sequencer runs the soft clear with a four-state machine (``clear_state_q``). A
``CTRL.soft_clear`` pulse in ``CLEAR_IDLE`` starts it, and a pulse in any other state is
ignored. ``seq_core_clear.active`` is the pulse itself or any state but ``CLEAR_IDLE``, so
every unit sees the request in the cycle that it arrives.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Action
   * - ``CLEAR_STOP``
     - No shift, no pop of the round queue, no phase B start and no swap. The phases already
       started run on. The state ends once ``cq_seq_phase`` shows no issue-wait and no
       drain-wait bit (``phase_seq_idle``), so every started phase has issued and drained.
   * - ``CLEAR_FLUSH``
     - One cycle, ``seq_core_clear.flush``. Every unit empties in this cycle, as its own
       section describes.
   * - ``CLEAR_BUS``
     - Waits until ``dma_seq_busy`` is low, then returns to ``CLEAR_IDLE``.

In the flush cycle the sequencer clears the flags, experiment and sequence numbers of every
position but keeps their slot numbers, so the slots go on in arrival order. The flush
state, the timer, the swap hold and the phase state (stage B, no wait bits, no Z capture
owed, no drain pulse) return to their reset values, and the record credits return to 16.
The frame unit keeps the feed-forward transfer that it presents, so the feed-forward credit
becomes 4 minus one when ``obs_seq_ff_valid`` is high and ``obs_seq_ff_taken`` low in
that cycle. The transfer returns that credit when it is taken.

The store keeps its arrays and states and drops only its kept FRESH mask, because the
flush cancels every capture and walk still owed, and the commit unit releases the held
banks and its fold-owed bits in the same cycle. The sequencer's own share is the Z capture
owed, the wait bits and the drain pulses, all returned to reset above. Once every started
phase has drained, each read of the processors has had its write-back, so no scoreboard
bit is set. A round that enters a slot later sets the slot's column blocks and check rows
FRESH and writes its syndromes at its shift, as after reset. A fold that leaves the commit
walk in the flush cycle still lands, in a slot that no round holds after the flush, and the
walk sends none after it.

The time from the request to the flush is set by the longest phase of one processor,
because no phase starts after the request and the wait ends two cycles after the last
drained pulse. The bound below adds the stalls that the processor can meet at the largest
table of each build: 48 circulants per side and rows of ten in the shipped build, 8
circulants per side and rows of four in the reduced one. A phase can also wait once for a
fold, because a layer's finish waits while its check round is a live fold target of the
round that owes the fold. The walk of one side takes one block row a cycle, which the
bound counts as the rows plus five cycles of pipeline (10 shipped, 7 reduced).

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Part
     - Shipped
     - Reduced
   * - Start pulse to the first read, for a start decided in the cycle before the request
     - 4
     - 4
   * - Reads of one phase, the span's check rounds of one side, one a cycle
     - 144
     - 16
   * - Wait of each later layer for the previous layer's last write-back (four cycles plus
       one write-back per entry), 14 layers shipped and 3 reduced
     - 196
     - 24
   * - Wait of the first layer for the neighbours' write-back of the previous phase
     - 14
     - 8
   * - Walk stalls, one cycle per layer at most
     - 15
     - 4
   * - Fold wait of one layer's finish: the older round's last phase B drains with one
       held layer's write-back and the registered drain pulse (30 shipped, 18 reduced),
       the Z capture, the Z walk, the start of the X walk and the X walk. This also covers
       a memory-2 bank, whose Z walk starts before the shift.
     - 52 (30 + 1 + 10 + 1 + 10)
     - 34 (18 + 1 + 7 + 1 + 7)
   * - Last write-back and the drained pulse
     - 15
     - 9
   * - Drained pulse to the flush cycle
     - 2
     - 2
   * - Total, request to flush (``CLEAR_FLUSH_LIMIT``)
     - 442
     - 101

``cq_pkg`` holds the total of each build, and the chain property checker asserts it on
every clear. The processor checker asserts the processor's own share of the table on every
phase, as the limits ``PROC_ISSUE_LIMIT`` (start pulse to ``issued``) and
``PROC_DRAIN_LIMIT`` (``issued`` or the previous ``drained`` to ``drained``), which
``cq_pkg`` also holds and the chain proofs assume for the reduced build (:doc:`formal`).
With the values of this release a phase started in the cycle before the request has issued
and drained within 1 + 406 + 14 cycles shipped and 1 + 39 + 8 cycles reduced, so the
processor checker fails a slow phase well before this bound would. The commit unit never
waits for the frame unit here, because a shift needs the newest round's Z capture
(memory-2 bank) or syndrome copy (memory-3 bank), so the round before it has already left
the engine. The longest request to flush seen in the memory-3 clear sweeps on the largest
memory-3 code was 160 cycles, and 29 cycles in the reduced build's soft clear and reset
test. After the flush the clear lasts as long as ``dma_seq_busy`` stays high, and with no
burst in flight ``active`` falls two cycles after the flush.

Commit and residual unit
------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port group
     - Meaning and timing
   * - ``seq_commit_retire_push``, ``seq_commit_retire``
     - One descriptor queued per shift, four at most
   * - ``seq_commit_drain_z``, ``seq_commit_drain_x``
     - Drain pulses, matched to the queued descriptors in order, one of each per descriptor
   * - ``commit_store_syn_slot``, ``store_commit_syn``
     - Slot of the head round, whose syndromes of both sides are copied in ``ENG_SYN``
   * - ``commit_store_capture_bank``, ``store_commit_capture_faults``
     - Bank whose 240 sign bits are captured, Z of the head round and then X
   * - ``commit_store_fold``
     - Three folds a cycle from one block row of one side, element ``k - 1`` into slot
       ``r + k``
   * - ``commit_proc_fold_hold``
     - Live fold targets of the round that owes a side's fold, from the second cycle after
       the shift until the cycle after that side's walk ends
   * - ``commit_store_block_valid``, ``commit_store_block_slot``
     - Retired round's banks refused to the processors until their captures
   * - ``commit_seq_shift_ready``, ``commit_seq_idle``
     - Levels to the sequencer
   * - ``commit_obs_valid``, ``obs_commit_ready``, ``commit_obs_data``
     - One result per valid round and per marker in retire order, held until taken
   * - ``seq_commit_clear``
     - Soft clear from the sequencer, only ``flush`` is used

The unit queues a descriptor at every retire push and keeps, for each descriptor, its two
drain flags and whether its syndromes have been copied, each side captured and each side
walked. The engine serves the head descriptor through these states in order.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - State
     - Action
   * - ``ENG_IDLE``
     - Latches the slot, then goes to ``ENG_SYN`` for a valid round, ``ENG_EMIT`` for a
       marker and ``ENG_RELEASE`` for an empty round
   * - ``ENG_SYN``
     - Copies both sides' syndromes of the slot into the residual, one cycle
   * - ``ENG_WALK``
     - Captures Z once its drain flag is set, then X once its drain flag is set and no
       earlier than the cycle after the Z capture. Each capture starts the walk of its side.
       Leaves when both walks have ended
   * - ``ENG_EMIT``
     - Offers the result until the frame unit takes it
   * - ``ENG_RELEASE``
     - Pops the descriptor once both drains of its slot have been seen

The same engine serves both bank kinds, because the capture points come from the drain
pulses. With a memory-2 bank in the shipped build the Z capture follows the phase A drain
and the X capture the phase B drain, as in release 1.0. With a memory-3 bank both pulses
arrive in one cycle, the Z capture follows one cycle later and the X capture one cycle
after that, without waiting for the Z walk.

Walk
~~~~

The walk (``cq_commit_walk``) takes one block row of one side a cycle with all of its
entries, in four registered stages.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Stage
     - Action
   * - Issue
     - Counts the rows of one side. A side that starts while the other side's rows are
       issued follows right after the last of them, Z ahead of X
   * - Select
     - Holds the row's entries, with the entries past the row's count made invalid
   * - Rotate
     - Holds each entry's column block of the captured faults, rotated onto the check lanes
   * - Out
     - Holds the XOR of the rotated blocks per coupling. Coupling 0 is XORed into the
       residual row, and couplings 1 to 3 leave as the three fold elements, each only when
       the round's ``fold_live_k`` is set and the row has an entry of that coupling
       (``fold_live_3`` counts only with a memory-3 bank)

Element ``k - 1`` goes to slot ``r + k`` modulo ``WINDOW``, where ``r`` is the slot of the
walked round, and the commit unit and the walk both take that sum from ``slot_add`` of
``cq_pkg``. A side's walk ends in the cycle that its
last row is in the out stage, and its last folds land in the store at the end of that
cycle. With the capture of a side in cycle ``t``, its
rows are issued in cycles ``t + 1`` to ``t + BLOCK_ROWS`` and the walk ends in cycle
``t + BLOCK_ROWS + 3``. For a memory-3 bank with both drain pulses in cycle ``d``, the Z
walk ends in cycle ``d + BLOCK_ROWS + 4`` and the X walk in cycle
``d + 2 * BLOCK_ROWS + 4``, which is 9 and 14 cycles in the shipped build and 6 and 8 in the
reduced build. The time no longer depends on the number of circulants.

Fold-owed bits
~~~~~~~~~~~~~~

Each side has one fold-owed bit (``owed_q``) with the index of the descriptor that owes it
and that round's live fold targets. At a retire push the bit of a side is set when the
descriptor queued at the previous push is valid, has a live fold and has not finished its
walk of that side. The bit clears in the cycle after that walk ends. A walk that ends in the
push cycle itself wins over the set, so a walk that finishes before or at the shift never
leaves a bit set. ``commit_proc_fold_hold`` shows the targets of every set bit, so the hold
is seen from the second cycle after the shift. No layer of the new slot can finish earlier,
because the phase starts in the first cycle after the shift.

A set bit reads clear at most ``FOLD_OWED_LIMIT`` cycles after the later of its set and the
last drain pulse of the round that owes it. With the drain pulse in cycle ``d``, the bit is
last set in cycle ``d + 2 * BLOCK_ROWS + 4``, as the walk timing above gives, so the limit is
``2 * BLOCK_ROWS + 5``, 15 cycles in the shipped build and 9 in the reduced build. The
commit checker holds the constant and asserts it on every bit.

Shift and held banks
~~~~~~~~~~~~~~~~~~~~

``commit_seq_shift_ready`` is low in the retire push cycle and whenever four descriptors are
queued. Otherwise it depends on the bank kind.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bank
     - Shift ready when
   * - memory-2
     - the newest descriptor is not valid or its Z side has been captured, and neither
       side's hold covers the newest descriptor's slot, which the next shift reuses
   * - memory-3
     - the newest descriptor is not valid or its syndromes have been copied, and no
       fold-owed bit is set. The shift never waits for a capture

While the head is valid and not yet X-captured and a newer descriptor is queued, the store
refuses the processors' variable reads (posterior and channel) of the head descriptor's X
bank. With a memory-3 bank the variable reads of its Z bank are refused by the same rule
until the Z capture. Check-row and syndrome reads of the new round in that slot are not
refused, because the capture takes only the retired round's posterior signs. The head is the
retired round in both cases, because a shift past a valid round needs that round's copy
(memory-3) or Z capture (memory-2), and the engine reaches a descriptor only after the one
before it has left.

``commit_seq_idle`` is high when no valid round or marker descriptor is queued and no result
is offered.

Soft clear
~~~~~~~~~~

During a soft clear the unit runs on, because the processors still drain and may wait on a
fold hold, but the frame unit takes no result. In the flush cycle the descriptor queue with
its flags and pointers, the engine, the walk pipeline and the fold-owed bits return to their
reset values, so every pending capture and walk is cancelled. A fold that is in the out
stage in the flush cycle still lands, in a slot that no round holds after the flush, and no
fold leaves the walk after it. From the cycle after the flush no hold is set and no bank is
refused.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Storage
     - Size
     - Bits
     - Reset
   * - Descriptor queue
     - 4 x 47
     - 188
     - no
   * - Descriptor flags (drains, copy, captures, walks)
     - 4 x 7
     - 28
     - yes
   * - Faults
     - 2 x 240
     - 480
     - no
   * - Residual syndromes
     - 2 x 80
     - 160
     - no
   * - Fold-owed bits, descriptor index and targets
     - 2 x (1 + 2 + 12)
     - 30
     - yes
   * - Correction live bits, per descriptor and in the walk
     - 4 x 3 + 3
     - 15
     - no
   * - Walk pipeline
     - issue, select, rotate and out stages
     - 408
     - valid bits only

Observable and frame unit
-------------------------

The unit takes one result at a time (``obs_commit_ready`` is its idle state). For a valid
round ``cq_obs_flips`` requests the 32 observable rows, X first, one a cycle, and each
returned row is ANDed with the 160 data faults of its side and reduced to one flip bit. The
flips are ready 36 cycles after the result is taken. A marker skips this step. The unit
then pushes one feed-forward entry, updates the frame, and pushes the result's records one
a cycle in the order round (or error), fault parts 0 to 2, end.

The post-processed and unsolved flags of a valid round's result go into the headers of its
round and fault records, and the end and error records leave them 0. The same flags leave
as the event's ``side_post_processed`` and ``side_unsolved`` fields in the cycle after the
result is taken, with ``round_committed``. The faults of a result already include the
post-processor's correction, so the flips need no change. The end and error records share
one body (frame, round count), formed once.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Storage
     - Size
     - Bits
     - Reset
   * - Feed-forward queue (``cq_fifo``)
     - 4 x 98
     - 392
     - pointers only
   * - Record queue (``cq_fifo``)
     - 16 x 256
     - 4,096
     - pointers only
   * - Last-record tags
     - 16 x 1
     - 16
     - pointers only
   * - Result copy
     - 684
     - 684
     - no
   * - Frame, round count, experiment, open flag
     - 32 + 16 + 16 + 1
     - 65
     - yes

The queues never refuse a push, because the sequencer reserved their room at the shift
that moved the round into position 11. The record tag marks the last record of a result,
and its pop returns five record credits.

While ``seq_obs_clear.active`` is high the unit takes no result, pushes no transfer or
record, and offers no record to the DMA, so ``obs_dma_record_valid`` falls without a
handshake. Queued transfers are still presented and taken. In the flush cycle the unit
returns to its idle state, closes its frame, stops the flip product and empties the
record queue with its tags. The feed-forward queue keeps only the transfer that
``ff_valid`` presents, unless ``ff_ready`` takes it in that cycle, because a presented
transfer may not be withdrawn (``cq_fifo`` with ``CLEAR_KEEPS_HEAD``).

Result DMA
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port group
     - Meaning and timing
   * - ``obs_dma_record_valid``, ``dma_obs_record_ready``, ``obs_dma_record``,
       ``obs_dma_record_last``
     - Head of the frame unit's record queue. Ready is combinational from DMA flops and the
       clear, high while the buffer has room or the DMA is in the error state, and low in
       reset and while a soft clear is active.
   * - ``regs_dma_ring``
     - Base, size and head levels from the register flops. ``restart`` and ``error_clear``
       are combinational from the completing APB write, in the cycle that the registers
       change.
   * - ``dma_regs_status``
     - Tail and the counts of records written and dropped from flops. The idle level and
       the response-error pulse are combinational from flops, so the registers use them
       without another stage.
   * - ``seq_dma_clear``, ``dma_seq_busy``
     - Clear active level and flush pulse in, and the busy level (a burst is issued and its
       response not yet seen) out, from flops
   * - ``m_axi_*``
     - Address and data channels from flops, ``bready`` equal to the synchronized reset

A record taken from the queue is written into the record buffer (``cq_ram_1r1w``, 16
records of 256 bits) at ``write_slot_q``. Records not yet in a burst are counted in
``unbound_q``. A burst binds the oldest unbound records by advancing ``bind_slot_q``, and
the W register reads them back one 64-bit beat a cycle at ``read_beat_q``. A record's slot
is free once its fourth beat has been loaded into the W register. The burst queue holds the
record count of every burst from its issue to its response, with one pointer for the beats
and one for the responses.

Pipeline and timing
~~~~~~~~~~~~~~~~~~~

The burst decision uses only flops, and no bus ready reaches it. The limits are prepared in
two stages. The first adds the ring base and the issue pointer into the next record address
(``next_record_addr_q``, 35 bits). The second forms the page room from its low seven bits,
the ring-end room from the issue pointer and the size mask, and the free room from one
20-bit addition of the head and the inverted issue pointer, and it registers the smallest,
saturated at four, as ``limit_q``. The decision compares ``limit_q`` with ``unbound_q``,
checks the newest record's last flag (``newest_last_q``), and loads the address register,
the issue pointer, the bind pointer and the burst queue. Because the limits lag the issue
pointer by two cycles, ``settle_q`` blocks the decision for two cycles after each burst, a
ring restart and the end of an error, so bursts are issued at least three cycles apart.

``awready`` only clears ``aw_valid_q``, and a new burst waits until it is low. ``wready``
enables the W register, which loads the next beat of the oldest burst whose beats are owed.
The beat is read through a 16-to-1 record multiplexer and a 4-to-1 word multiplexer from the
registered read pointer. Responses are registered (``b_seen_q``, ``b_error_q``) before they
pop the burst queue and add to the 20-bit tail.

.. list-table::
   :header-rows: 1

   * - Event in cycle ``c``
     - Effect
   * - Record handshake
     - counted as unbound in ``c + 1``, address valid from ``c + 2`` at the earliest
   * - Burst issued (``awvalid`` rises)
     - first beat valid from ``c + 1`` at the earliest, before or after the address
       handshake, and the next burst from ``c + 3``
   * - Response handshake
     - tail, error state and error pulse in ``c + 1``, counts to the registers in ``c + 2``

A round gives at most five records, 20 beats, per 480-cycle slot, so the bus needs a small
part of its bandwidth, and bursts three cycles apart do not limit it.

Errors and the soft clear
~~~~~~~~~~~~~~~~~~~~~~~~~

``state_q`` is ``RING_RUN``, ``RING_ERROR`` or ``RING_DRAIN``. A failing response moves it to
``RING_ERROR`` and, when the state was ``RING_RUN``, counts ``records_pending_q`` (the
records of every burst in the burst queue) as dropped. ``discard_q`` then empties the
unbound records in the next cycle and counts them, so no cycle counts more than 16 records
plus one dropped on arrival. In ``RING_ERROR`` records are taken and dropped at once, and
responses only pop the burst queue. The error clear moves the state to ``RING_DRAIN``, in
which records are buffered and no burst is issued. When the burst queue is empty, the issue
pointer is set to the tail and the state returns to ``RING_RUN``. Every burst in the queue
at the clear was issued before it, because no burst is issued outside ``RING_RUN``.

While ``seq_dma_clear.active`` is high the DMA takes no record and issues no burst. The flush
pulse moves the write pointer back to the bind pointer without counting, and the bursts
already issued finish as usual.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Storage
     - Size
     - Bits
     - Reset
   * - Record buffer (``cq_ram_1r1w``)
     - 16 x 256
     - 4,096
     - no
   * - Burst queue (records per burst)
     - 4 x 3
     - 12
     - yes
   * - Buffer pointers, occupancy, unbound count, last flag
     - 4 + 4 + 6 + 5 + 5 + 1
     - 25
     - yes
   * - Issue pointer, tail, next record address, limit, settle count
     - 20 + 20 + 35 + 3 + 2
     - 80
     - yes
   * - Burst pointers and counts, records in flight, beat in burst
     - 3 x 2 + 3 + 3 + 5 + 4
     - 21
     - yes
   * - Address register (valid, address, length)
     - 1 + 40 + 8
     - 49
     - yes
   * - W register (valid and last, data)
     - 2 + 64
     - 66
     - valid and last only
   * - Response register, state, discard flag, counts
     - 2 + 2 + 1 + 10
     - 15
     - yes

Records are not messages, posteriors, channel terms or priors, so the record buffer does not
count against the storage limit.

Credits and deadlock
~~~~~~~~~~~~~~~~~~~~

The sequencer moves a round into position 11 only while five record places are free in the
record queue, so the frame unit never waits for the queue and nothing ahead of the queue
waits for the DMA. The DMA in turn needs only the bus and the host to make progress, never
the chain:

* The beats of an issued burst are already in the buffer, so they need only ``wready``, and
  its response needs only the slave.
* Unbound records become a burst once ``L`` of them are buffered or the newest ends a
  result. When fewer than ``L`` are buffered and the newest does not end a result, the rest
  of that result is already in the record queue, because the frame unit pushes a result's
  records in consecutive cycles. If the buffer is full, at least 13 of its records are
  bound and leave through the W channel, so room appears and the rest is taken.
* With the ring full (``L`` is 0), the buffer fills, then the queue, the sequencer runs out
  of record credits and stops shifting, and the round queue fills until ``tready`` falls.
  Nothing is lost, and a host write of ``RING_HEAD`` that frees room restarts the chain
  through the same steps in reverse.
* In the error state records are dropped as they arrive, so an error never stops the chain.
  In ``RING_DRAIN`` the buffer can fill, and it drains once the owed responses have arrived.

A full ring therefore holds back up to 32 records, 16 in the buffer and 16 in the queue,
before the chain stops.

Soft readout
------------

Soft rounds add a bin path beside the syndrome path. The bins of a round go from the
ingest's assembly register into a bin queue that moves in step with the round queue, and
when the round enters the window they move into the bin buffer, which processor 0 reads at
its FRESH reads. Everything else sees only the soft flag.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``ingest_seq_head.soft_round``
     - ingest, sequencer
     - the head round is a soft round (0 for markers)
   * - ``ingest_bin_bins``
     - ingest, bin buffer
     - the bins of the entry popped in the previous cycle, as ``cq_round_bins_t``, in
       measurement-variable order; undefined after a hard round or a marker
   * - ``seq_store_shift.soft_round``
     - sequencer, store and bin buffer
     - with ``valid``, a valid soft round entered at the shift of the previous cycle (the
       soft flag of window position 0)
   * - ``seq_proc_ctrl.window[p].soft_round``
     - sequencer, processors
     - the round at position ``p`` is a soft round
   * - ``cfg_core_active.soft_prior``
     - tables, bin buffer
     - the active soft prior tables, ``[side][bin]``
   * - ``bin_proc_prior``
     - bin buffer, processor 0
     - in the cycle of processor 0's variable read request, the soft priors of the
       requested block in variable order (a ``cq_chan_word_t``), 0 where the request is
       not a measurement block of a soft round at positions 0 to 3
   * - ``bin_proc_hit``
     - bin buffer, checkers
     - the request names a measurement block of a soft round that the buffer holds

The round queue is one pointer and level control (``cq_fifo_ctrl``, the control that
``cq_fifo`` uses too) with two arrays on its addresses: the entries in ``cq_ram_1r1w`` and
the bins in ``cq_ram_1r1w_reg``, 16 entries of 480 bits, 7,680 bits in all. Both take every
push, markers and hard rounds included, so an entry and its bins always share one address.
The bin array is read in every cycle in which the queue holds an entry, so that the pop,
which the sequencer decides late in the cycle, drives no RAM pin. Its read address is a copy
of the read pointer of its own (``round_queue_read_copy_q``), which steps with every pop and
returns to 0 only at reset, like the pointer. The macros' address pins load that net
heavily, and on the pointer itself they slowed the head select into the sequencer. The
ingest checker asserts that the copy equals the read pointer (``assert_read_copy_agrees``).
The bins of a popped entry are on ``ingest_bin_bins`` in the cycle after the pop, which is
the cycle in which the sequencer's shift reaches the store.

The bin array is the RAM wrapper ``cq_ram_1r1w_reg``, which registers its read. The
data is defined only in the cycle after a read, and not after a read of the word written in
the same cycle. The queue never reads such a word, because its two addresses meet only
when it is empty, when it does not read, or full, when it does not write. An array of up to
4,096 bits is a ``cq_ram_1r1w`` flop array with a register on its read, and a larger one tiles the ASAP7 register file macro
``fakeregfile_32x46`` (32 words of 46 bits, one read and one write port) across its width,
with every write mask bit set. The limit is ``FLOP_ARRAY_BITS`` of ``cq_pkg``, and
``cq_ram_1r1w`` and ``cq_ram_1r2w`` stop elaboration above it through
``cq_ram_size_check``. The shipped bin queue takes 11
macros with 16 of their 32 words used and the top 26 bits of the last macro unused. The
reduced build's bin queue (16 x 24 bits) is flops. The macro model for simulation is in
``dv/models/``, and synthesis lint keeps the macro as a black box.

The bin buffer (``cq_bin_buffer``) has one entry for each of positions 0 to 3
(``BIN_POSITIONS``, the coupling memory plus one), with the physical slot and soft flag of
its round and, for a soft round, the round's bins. At each ``seq_store_shift.valid`` the
entries move one older, the entry of position 3 is dropped, and entry 0 takes the shift's
slot and soft flag. It takes ``ingest_bin_bins`` only when ``seq_store_shift.soft_round``
is set, and bins move on only behind a soft entry. The flush of a soft clear clears every
soft flag. A measurement block whose only entries are in H3 is first read when its round
is at position 3, by a layer of processor 0 at position 0, and finds its bins in the last
entry. In the reduced build the four entries cover the whole window.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Register
     - Size
     - Bits
     - Reset
   * - Soft flag and slot (``entry_q``)
     - 4 x 5
     - 20
     - yes, to 0
   * - Bins (``bins_q``)
     - 4 x 480
     - 1,920
     - no

The lookup is combinational on processor 0's variable read request and, like the store's
read address, ignores its valid. A soft entry matches when its slot equals the request's
bank slot. The four positions always hold four different slots, so at most one entry
matches and a read finds only the bins of the round that owns the slot. When an entry
matches and the column block is a measurement block (10 to 14, or 2 in the reduced build),
``bin_proc_hit`` is set and lane ``t`` of ``bin_proc_prior`` is ``soft_prior[side][bin]``
for the bin of variable ``t`` of the block. Otherwise the word is 0. The lookup starts at
processor 0's request registers and runs beside the store read, and the processor only
rotates and registers its result in the issue cycle, so the store read path, which is the
worst path of the read stage, gains no select.

In the processor, the issue stage looks up with every entry's circulant and slot whether
its variable round is soft (``seq_issue_window[target].soft_round``) and its column block
is a measurement block, and the edge tag carries the result (``soft_measurement``). The
rotated soft priors are registered only for a marked entry. In r1 a FRESH marked block
takes them as its channel term with ``P - L = 0``, which is what ``P = L = prior`` gives,
and r2 writes them back as ``L``. A STALE marked block is not refreshed and goes on like a
CURRENT block, so ``P`` is used as stored and ``L`` is not written. Hard rounds and data
blocks take the same path as before. Processors 1 to 3 never read a FRESH block of a soft
round, so they are built without the soft prior path (``SOFT_PRIORS`` is set from
``PROC_INDEX`` in processor 0 alone), take the FRESH channel term from the prior only, and
have the input tied to 0.

``cq_bin_buffer_checker`` asserts that the soft entries hold distinct slots, that a
request matches at most one entry, that the entries move one older at a shift and hold
between shifts, that a soft clear empties them, that the hit flag and a zero word follow
the match, and that the bins loaded for a soft round are known. It also keeps its own copy
of the four newest rounds from the shift and the ingest's bins, and asserts that the hit
and every lane of the prior equal the copy's, with a cover point for a hit at each
position. ``cq_boundary_props_checker``
asserts in every test that each FRESH read of a soft measurement block is processor 0's,
that it hits the entry of its variable round's position, loaded at that round's own shift
with the same experiment and sequence number (``a_soft_read_bins``), and that its layer
belongs to the check round at position 0 (``a_soft_read_layer``). The ``reads`` task of
:doc:`formal` proves the bin part for every read of a soft measurement block by processor
0's layers at position 0, FRESH or not (``h_bins_formed``, ``a_soft_bins_own``). That the
first read of a block always comes from such a layer follows from the schedule and is
checked by simulation only.

Coupling memory 3
-----------------

A bank whose circulant lists hold an entry with coupling 3 is a memory-3 bank. The table
check records this in the bank (``memory3``), and the flag moves with the bank at a swap.
``cq_pkg`` sets ``COUPLING`` to 3 in both builds, so every processor claims and reads
positions up to ``SPAN * i + SPAN + 2`` and the walk evaluates couplings 0 to 3. A
memory-2 bank decodes exactly as in release 1.0, with the same capture points, and its
slot times are unchanged.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``cfg_core_active.memory3``
     - tables, every unit
     - the active bank is a memory-3 bank; changes only at a swap, when the window and the
       commit unit are empty
   * - ``seq_commit_retire.fold_live_3``
     - sequencer, commit unit
     - the round at position 8 (``WINDOW - 4``) after the shift is valid and no round at
       positions 8 to 10 is a first round (positions 0 to 2 in the reduced build)
   * - ``seq_commit_drain_z``, ``seq_commit_drain_x``
     - sequencer, commit unit
     - capture triggers, one of each per slot. A memory-2 bank keeps the release 1.0 points.
       A memory-3 bank raises both in the same cycle, one cycle after processors
       ``CAPTURE_PROC_FIRST`` (``NUM_PROC - 2``) and ``NUM_PROC - 1`` have both drained
       phase B (processors 2 and 3 shipped, 0 and 1 reduced)
   * - ``commit_seq_shift_ready``
     - commit unit, sequencer
     - level, low in the retire push cycle and while four descriptors are queued.
       Otherwise, with a memory-2 bank, the newest descriptor is not a valid round or has
       had its Z capture, and no fold hold names its slot, as in release 1.0. With a
       memory-3 bank the newest descriptor is not a valid round or has had its syndromes
       copied (``ENG_SYN`` passed), and no fold-owed bit is set. A memory-3 shift never
       waits for a capture
   * - ``commit_proc_fold_hold``
     - commit unit, processors
     - level per side and slot: the side's fold-owed bit is set and the slot is a live fold
       target (slot ``r + k`` with ``fold_live_k``, and ``k = 3`` only with a memory-3 bank)
       of the round ``r`` that owes it
   * - ``commit_store_fold``
     - commit unit, store
     - ``cq_syn_folds_t``: element ``k - 1`` XORs one row's H``k`` mask into slot ``r + k``
       of the walked side. The three elements of a cycle share side and row and name three
       different slots
   * - ``commit_store_block_valid``, ``commit_store_block_slot``
     - commit unit, store
     - per side, variable reads of the named bank are refused. Side X as in release 1.0. Side Z, with
       a memory-3 bank only, from the cycle that a newer descriptor is queued until the
       retired round's Z capture
   * - ``seq_store_clear``
     - sequencer, store
     - the soft clear (``cq_clear_t``); its flush drops the kept FRESH masks

Each side has one fold-owed bit in the commit unit. At every shift the bit is set if the
round retiring from position 11 at that shift has a live fold (``fold_live_1`` to
``fold_live_3``, the last only with a memory-3 bank) and the walk of that side has not
finished. A walk that ends in the cycle of the retire push leaves the bit clear. The bit
clears when that walk finishes, whether or not the walk wrote a fold, and the flush of a
soft clear and the reset clear it. It is seen on ``commit_proc_fold_hold`` from the second
cycle after the shift. The same bit serves both bank kinds and both builds.

A processor's layer finishes when its check node takes the syndrome bits of its check
round, which is the only point at which a layer uses the syndrome. A layer's finish waits
while ``commit_proc_fold_hold`` is set for its check bank. Its reads and its check-node
update do not wait, and the next layer's reads go on as far as the edge buffer and the
accumulators allow. Write-back of the held layer, and of every later layer, follows its
finish in layer order.

The commit walk takes one block row of a side a cycle with all of its entries: the H0
entries are XORed into the residual and the H1 to H3 entries into the three elements of
``commit_store_fold``, each only when its ``fold_live_k`` is set. With a memory-3 bank
both drain pulses come in one cycle, the Z capture follows in the next cycle and the X
capture one cycle later, without waiting for the Z walk. The X walk issues its rows right
after those of the Z walk.

At every shift the store keeps the FRESH masks of both sides of the slot that the shift
refills, until the next shift, and a capture of either side of that slot uses its kept
mask. A memory-3 bank needs the kept mask for both captures, a memory-2 bank for the X
capture only.

Sequencer, store and bin buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer reads ``cfg_core_active.memory3`` as ``cfg_seq_memory3`` and raises the drain
pulses of that bank kind, as the sequencer's capture table gives. With a memory-3 bank it
never sets the Z capture owed, so a shift waits for neither capture. A swap waits until the
started phases have drained, so the kind never changes under the drains of a slot. The
store XORs all three fold elements in one cycle and keeps the FRESH masks of both sides of
the refilled slot until the next shift or a soft clear. On either side alike it refuses the
variable reads (posterior and channel) of a held bank's blocks. The new round's check-row
and syndrome reads of that bank are served, because the capture takes only posterior signs.
The bin buffer holds positions 0 to 3, and only processor 0 reads it.

Tables and slot bound
~~~~~~~~~~~~~~~~~~~~~

The table check accepts coupling 3, counts H0 to H3 together against the limit of 48
circulants a side, and keeps a memory-3 flag per bank that moves with the bank at a swap
(Registers, tables and priors). The slot bound of a memory-3 bank adds the barrier wait,
the capture hold and the fold hold (Window processor, Worst-case slot time). A memory-2
bank keeps its release 1.0 bound.

Processor
~~~~~~~~~

Processor ``i`` claims and reads positions ``SPAN * i`` to ``SPAN * i + SPAN + 2``, clipped
to the window, and its walk evaluates couplings 0 to 3 with the live-edge rule. Edges to
positions 12 to 14 are dropped as committed. A layer's finish waits for
``commit_proc_fold_hold`` and its first read does not (Window processor, Hazards). A
memory-2 bank keeps the slot times of release 1.0. Only processor 0 builds the soft prior
path, which also serves a measurement block whose only entries are in H3, first read at
position 3 by processor 0's position-0 layers.

Commit unit
~~~~~~~~~~~

The commit unit serves both bank kinds with one engine and takes its capture points from the
drain pulses alone. When both pulses come in one cycle it captures Z and then X one cycle
later. It walks one block row a cycle and keeps one fold-owed bit per side (Commit and
residual unit). A set bit shows on ``commit_proc_fold_hold`` from the second cycle after
the shift. A memory-2 bank has no H3 entry, so ``fold_live_3`` makes a fold live only with
a memory-3 bank, and a memory-2 bank holds at most two targets.

Storage count
-------------

The storage table of :doc:`decoder` counts the store's arrays, the edge buffers, the
check-node accumulators, the prior, strength and normalization tables, the soft prior
tables and the processors' scaled normalization tables (``scaled_q``, 256 bits), 128,996
bits against the limit of 131,072. The synthesis summary of ``make synth`` counts the
arrays of the RAM wrappers and the soft prior tables among them (125,312 and 192 bits), and
lists the bins apart. The accumulators, the scaled tables and the other tables were counted
from the RTL.

The bins are input data and are listed apart from the limit wherever they are held: the
ingest's assembly register (480 bits), the bin queue (16 x 480 = 7,680 bits) and the bin
buffer, whose four entries hold the rounds at positions 0 to 3 (4 x 480 = 1,920 bits).

A pipeline register that only carries a value from one stage to the next is logic and
counts in the cell area of ``make synth``. These are the r1 posterior, channel term and
scaled prior, the r2 posterior less channel term, new channel term and old message, the r3
magnitude and sign, and the ``v2c`` that write-back looks up a cycle ahead (3,176 bits,
listed below the storage table). The per-lane strength copies of r1 (4 x 16 x 4 = 256
bits), the strength of the issue register (4 x 4 = 16 bits), the r3 syndrome bits
(4 x 16 = 64 bits) and the r1 soft priors of processor 0 (96 bits) are pipeline registers as
well. Bus staging registers that carry a table
word only in passing, the syndromes, the faults, the residuals and the records (the record
queue and the DMA's 4,096-bit record buffer) are not counted.

Post-processor
--------------

The post-processor (``cq_post``) sits inside the commit unit and takes the active bank's
rows. The commit unit hands it a side's residual after that side's walk, applies the
correction that it returns, and walks the correction's folds into the later rounds. A bank
whose ``POST_CFG`` enable is clear never starts a job, so it decodes with the same results
and the same cycles as a bank without the feature.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Signal
     - From, to
     - Meaning
   * - ``cfg_store_threshold``
     - top, store
     - thresholds 1 to 3 of the active bank
   * - ``store_commit_capture_levels``
     - store, commit unit
     - levels of the captured bank, 2 bits a variable, valid with
       ``store_commit_capture_faults``
   * - ``commit_post_job``
     - commit unit, ``cq_post``
     - one job per side, valid for one cycle, its fields held until the result or a flush
   * - ``post_commit_busy``, ``post_commit_result``
     - ``cq_post``, commit unit
     - a side's job is running; its result, valid for one cycle
   * - ``commit_post_flush``
     - commit unit, ``cq_post``
     - the soft clear's flush, which cancels both jobs
   * - ``seq_commit_post_release``
     - sequencer, commit unit
     - per side, the phase-A layers that read the correction targets of that side have
       finished in this slot. Constant 1 for a side that no phase-A layer reads
   * - ``commit_proc_post_hold``
     - commit unit, processors
     - per side and slot, a finish on that check bank must wait for a correction

Level capture
~~~~~~~~~~~~~

The store captures the levels of a side with its signs, from the same bank select. It
quantizes the 240 selected posteriors with ``post_level`` of ``cq_pkg`` against the active
thresholds, so one set of 480 comparators serves every bank. A FRESH block reads level 0,
as it reads no fault. The commit unit keeps the levels of both sides (2 x 240 x 2 = 960
bits, counted as posterior storage) until the round's result has left.

Jobs and results
~~~~~~~~~~~~~~~~

The commit unit keeps the post-processing state of the head round only, per side.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Set and cleared
   * - ``post_due_q``
     - Set when the side's walk ends with a nonzero residual and the active bank enables the
       post-processor, cleared when the job starts
   * - ``post_busy_q``
     - Set when the job starts, cleared by its result
   * - ``post_processed_q``, ``unsolved_q``
     - The result's flags, 0 unless a job ran
   * - ``correction_due_q``
     - Set by a solved result when the round has a live fold, cleared when the correction
       walk starts or when the retired round's correction live bits are all clear
   * - ``correction_walking_q``
     - Set when the correction walk starts, cleared when it ends

All of them are cleared when the engine copies the next round's syndromes, by the soft
clear's flush and by reset. A job starts in the cycle after its side's walk ends, once
``post_commit_busy`` of that side is low. It carries the residual, the levels and the
round's final flag, which stay in the unit's registers until the result. A solved result
XORs the correction into the side's faults, clears its residual and keeps the correction for
the walk. An unsolved result leaves both unchanged.

``ENG_WALK`` leaves for ``ENG_EMIT`` once both walks have ended and no job is due or busy.
A walk that ends with a zero residual adds no cycle, so the state sequence of a bank with the
enable clear is unchanged. With the walk's last cycle at ``t``, the job starts at ``t + 1``
and its result comes by ``t + 1 + POST_RESULT_LIMIT``, and the result is offered in the next
cycle. The added latency is therefore at most ``POST_RESULT_LIMIT + 2`` cycles (44 in the
shipped build and 22 in the reduced build), against the specification's limit of 64.

Correction walk
~~~~~~~~~~~~~~~

The row walk serves correction walks beside the fault walks. Each request carries its kind
through the four stages. A correction walk reads the kept correction in place of the faults
and drops its H0 sums, because the post-processor has already cleared the residual that they
explain. Its H1 to H3 sums leave as folds under the round's correction live bits, which the
next paragraph defines. The walk latches the fold target slots at either kind of start, the
fault walk's live bits only at a fault-walk start and the correction's live bits only at a
correction-walk start, and holds each until its next such start. The two sets are kept
apart because the correction walk of one side can overlap the fault walk of the other. Fault
walks go first, then Z ahead of X.

The correction folds after the shift that retires its round, into the rounds at positions
``12 - k``. An abort marker that enters at that shift has already cleared them, so the
round's own ``fold_live_k``, which describe positions ``11 - k`` before that shift, can name
a target that takes no fold. The commit unit therefore keeps three correction live bits per
descriptor (``desc_correction_live_q``). They are written when the next descriptor is
pushed, from that descriptor's flags, and are read through the same head pointer as the
descriptor:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Coupling
     - Correction live bit, from the next descriptor
   * - H1
     - ``valid`` and not ``first_round``
   * - H2
     - ``fold_live_1`` and not ``first_round``
   * - H3
     - ``fold_live_2`` and not ``first_round``, with a memory-3 bank only

Without an abort between the two pushes they equal the round's ``fold_live_k``. A side's
correction walk starts only when all of the following hold:

* the side's result was solved and the round has a live fold;
* the round has retired, which means that a newer descriptor is queued behind it;
* one of the round's correction live bits is set;
* ``seq_commit_post_release`` of the side is set, or a second newer descriptor is queued.

A retired round whose correction live bits are all clear drops its due correction without a
walk.

The sequencer raises the release of a side once every processor that reads a correction
target's check rows of that side in phase A has passed the phase-A issue barrier of the
slot. A processor's waiting finishes hold its barrier, so by then every such layer has read
its syndrome. The targets are the check rounds at positions ``WINDOW - 3`` to ``WINDOW - 1``.
In the shipped build only processor 3 reads them, on side Z in phase A, so side X is always
released. In the reduced build processor 0 reads side X and processor 1 side Z, so both
sides wait. The release clears at every shift and at the soft clear's flush.

The head round stays at the head of the descriptor queue until both correction walks have
ended, because ``ENG_RELEASE`` pops only then. This is what orders the correction against
the next round. That round's syndrome copy sees the correction's H1 fold, and neither of its
captures can start before the correction walk of the round before it has ended. With a
memory-2 bank in the shipped build the Z correction walk therefore goes ahead of the next
round's Z capture, which follows processor 3's phase-A drain.

The same wait keeps the H1 target's slot from being reused before the correction lands
there, and the H2 and H3 targets' slots are reused later still. The shift after the retiring
one gives the H1 target's slot to the entering round, and it waits for the target's syndrome
copy (memory-3 bank) or Z capture (memory-2 bank), which come only after the pop. A target
that is not valid sets no such wait, but then every correction live bit of the round is
clear, so no fold is owed.

Owed bits and the finish hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The owed bit of a side (``correction_owed``) is set while the active bank enables the
post-processor, the head round is valid and retired, one of its correction live bits is set,
and that side has not yet walked, has a job due or busy, or has its correction walk due or
running. It therefore rises at the shift that retires the round, stays set across later
shifts until the side is settled, and falls once the side's residual was zero, its result
was unsolved or its correction walk has ended. The flush and reset clear it with the state
above.

``commit_proc_post_hold`` shows the targets of the round's correction live bits on a side
while its owed bit is set and the side is released (or a second newer descriptor is queued).
Each processor ORs it with ``commit_proc_fold_hold``, so a finish on a target waits until
the correction has landed. The release spares the phase-A layers of the slot that the
retiring shift starts, which must finish without the correction, and whose finish the
correction walk itself waits for. The fold-owed bit keeps its memory-3 meaning and never
counts the correction.

Timing constants
~~~~~~~~~~~~~~~~

``cq_pkg`` gives two figures that the table check's slot bound uses.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Term, in cycles
     - Formula
     - Shipped
     - Reduced
   * - Correction walk, from its start to its last fold behind a walk of the other side
       (``POST_D_WALK_CYCLES``)
     - ``2 x BLOCK_ROWS + 4``
     - 14
     - 8
   * - Last phase-B drain after the shift
     - ``PROC_DRAIN_LIMIT``
     - 14
     - 8
   * - Drain pulse and drained flag to the Z capture
     - 2
     - 2
     - 2
   * - Z and X fault walks, X behind Z
     - ``2 x BLOCK_ROWS + 3``
     - 13
     - 7
   * - Job start and correction walk start
     - 2
     - 2
     - 2
   * - Job
     - ``POST_RESULT_LIMIT``
     - 42
     - 20
   * - Correction walks to the last fold
     - ``POST_D_WALK_CYCLES - 1``
     - 13
     - 7
   * - Shift to the last correction fold (``POST_D_LIMIT``)
     - sum of the five terms above
     - 86
     - 46

``POST_D_LIMIT`` holds for a side that needs no release. A released side's walk ends at most
``POST_D_WALK_CYCLES`` cycles after the later of its release and ``POST_D_LIMIT`` less that
walk.

The table check bounds a bank that enables the post-processor by ``max(A + R, POST_D_LIMIT) +
B``. In the reduced build ``R`` is ``PROC_DRAIN_LIMIT + POST_D_WALK_CYCLES``. A phase-B
finish there waits at most for a correction walk that starts in the cycle after its release,
and the release comes no later than the end of phase A, so the wait stays within ``A + R``.
In the shipped build ``R`` is 0, because the only finishes that wait are processor 3's phase-B
X layers, whose release is immediate and whose walk ends by ``POST_D_LIMIT``. The Z correction
walk holds no finish of its slot, but the next shift waits for it, because the next round's
capture (memory-2) or syndrome copy (memory-3) follows the pop. That wait ends at most
``POST_D_WALK_CYCLES + 5`` cycles after processor 3's phase-A barrier, which is within ``B``
for any bank whose phase-B figure is at least 19 cycles. The table check raises a shorter
phase-B figure to ``POST_RELEASE_SHIFT_CYCLES`` (``POST_D_WALK_CYCLES + 5``) to cover it.

Soft clear, reset and swaps
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The soft clear's flush drives ``commit_post_flush``, which cancels both jobs, and clears the
post-processing state, the correction walk's requests and the owed bits with the rest of the
unit. No correction fold leaves the walk after the flush. ``commit_seq_idle`` stays low while
a descriptor is queued, a result is offered or either side of the post-processor is busy.
Because a round stays queued until its correction walks end, a swap waits for every
correction fold. A round that retired before an abort still walks its correction, and the
live flags that it took on entering position 11 keep its folds out of rounds of other
experiments.

Checks
~~~~~~

The commit checker asserts that a solved correction's H0 syndrome equals the job's residual,
that a job starts only with the enable set and a nonzero residual, that the owed bit of a
released side clears within ``POST_D_LIMIT`` of its shift or within ``POST_D_WALK_CYCLES + 1``
cycles of its release, that a capture never starts while the round before still owes its correction walk
on that side, and that a result leaves at most ``POST_ADDED_LIMIT`` cycles after its last
walk. It checks every correction fold against its round's live targets and slots, requires
it after the round's retirement and after the phase-A barrier of the target's owner when
that owner reads the side in phase A, and requires the post-processor hold on its target.
The chain property checker accepts a correction fold from the round committed last and
extends its soft clear bound by ``POST_D_LIMIT`` when the enable is set. The processor
checker treats the post-processor hold like the fold hold and extends the issue limit by
``POST_D_LIMIT`` when the enable is set. The chain property checker's changes apply to its
immediate form for the proof tool as well. The commit and processor checkers have no such
form.

Post-processor engine
~~~~~~~~~~~~~~~~~~~~~

``cq_post`` holds one engine per side (``cq_post_engine``), each with its own elimination
basis (``cq_post_basis``), so the two sides of a round are post-processed at the same time
and independently of each other. An engine takes one job, examines its candidates at one a
cycle, and returns whether the residual was solved together with the correction ``d``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Port
     - Meaning and timing
   * - ``cfg_post_row``
     - Rows of both sides of the active bank. The entries of coupling 0 are H0. The rows
       must not change while an engine is busy, which holds because they change only at a
       swap
   * - ``commit_post_job[side]``
     - ``cq_post_job_t``, valid for one cycle and only while the side's busy is low. The
       residual is never zero. You must hold the residual, the levels and the final flag
       until the result or a flush, because the engine reads them during the whole job
   * - ``post_commit_busy[side]``
     - High from the cycle after a job to the cycle before its result. It is low in the
       result cycle, so the next job can start there
   * - ``post_commit_result[side]``
     - ``cq_post_result_t``, valid for one cycle per job that no flush or reset cancelled.
       The correction is zero unless the side is solved, and it is held until the next job
   * - ``commit_post_flush``
     - Flush of the soft clear, which cancels the jobs of both sides in its cycle

Candidates and columns
^^^^^^^^^^^^^^^^^^^^^^

An H0 entry counts as the commit walk counts it: valid, below its row's count and of
coupling 0. Check ``t`` of a row meets lane ``(t + s) mod CIRC`` of the entry's column block,
where ``s`` is the entry's shift, so lane ``l`` meets check ``(l - s) mod CIRC``. The table
check refuses two entries with the same coupling and column block, so a row has at most one
H0 entry on a block. The engine therefore looks up one shift and a present flag for every
row and column block, and both the candidate mask and the columns are built from that
lookup. A bank that broke this rule would give wrong candidates and columns, but it cannot
become active.

In the job's cycle the engine rotates every row of the residual back through the shift of
each of the row's H0 entries and ORs the result onto the entry's column block. This gives the
candidate mask, from which the measurement blocks are cleared for a final round. The mask is
registered for the rest of the job. The H0 column of a picked variable (block ``b``, lane
``l``) is kept as one check lane per row, ``(l - s) mod CIRC`` for the row's entry on ``b``,
with a flag for rows that have no such entry. It is looked up in the pick cycle, beside the
find-first of the head word. That is the map of the commit walk, so H0
times a correction equals the walk's residual update.

Pick
^^^^

The candidates are split into pick words, one per level and column block, each holding the
block's 16 lanes (4 in the reduced build) that are candidates of that level. Ordering the 60
words by level and then by block gives the pick order word by word, and the lanes of a word
give it within the word. The engine keeps two registered words:

* the head word, from which the lowest remaining lane is picked and cleared every cycle;
* the next word, fetched ahead so that the head can take it in the cycle of its last pick.

A fetch takes the first word that is not empty and not yet fetched, through a find-first on
the 60 word flags, and marks it fetched. It fills the next word, or the head directly when
the head is ending and no next word is waiting. The loops that must close in one cycle are
the head's find-first and clear on 16 bits and the fetch's find-first and clear on the 60
word flags, and the pick keeps one candidate a cycle with no gap between words. The first fetch comes in the cycle after the job, once the candidate mask
is registered.

Stages
^^^^^^

The engine works in five registered stages.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Action
   * - Pick
     - Takes the lowest lane of the head word, looks up the check lane of the pick in each
       row, and writes the pick's index into slot ``j`` of the candidate list, where ``j``
       counts the picks of the job
   * - Column
     - Finds the basis vectors whose pivot check is set in the column. A vector's pivot is
       stored as its row and lane, so the test compares it with the column's lane of that
       row. The slot that the insert stage writes in the same cycle is tested against its
       registered pivot mask
   * - Reduce
     - XORs those vectors into the column, and their combinations into the one-hot
       combination of slot ``j``. The vector that the insert stage adds in the same cycle is
       then XORed in too when its pivot bit is set. The lowest set bit of the result is
       found for both choices ahead of that select and registered as the pivot mask
   * - Insert
     - A column that stays nonzero joins the basis with its pivot at its lowest set bit and
       is XORed into every other vector and into the residual that have that bit set,
       combinations included. A zero column is skipped
   * - Build
     - Turns the residual's combination into variables through the candidate list, eight
       list slots a cycle

The basis is kept in reduced row echelon form, so each pivot bit is set in its own vector
only and a column is reduced in one step. The column that the reduce stage takes while the
insert stage adds a vector is reduced against that vector as well before it is registered,
so the insert stage always receives a column that is reduced against the whole basis. The
two stages therefore take one candidate a cycle without a stall. Each vector and the
residual carry a combination with one bit per list slot (32 bits in the shipped build). The
residual enters unreduced at the job, because the basis is empty then.

The engine stops picking once the reduced residual is zero, once ``POST_CANDIDATES`` (32)
candidates have been picked, or when none remain. It decides in the first cycle in which
the residual reads zero (solved) or, when picking has stopped and the pipeline is empty, in
which it does not (unsolved). The candidates picked after the one that solved the side, at
most three, pass through without effect, because a zero residual has no pivot bit set. The
build stage then covers the list slots up to the highest bit of the residual's combination,
which is the slot of the solving candidate.

Cycle count
^^^^^^^^^^^

The cycle count runs from the job's cycle, counted as 0, to the result's cycle.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Outcome
     - Cycles
   * - Solved by the ``k``-th candidate examined
     - ``k + 7 + floor((k - 1) / 8)``
   * - Unsolved after ``n`` candidates, ``n`` at least 1
     - ``n + 6``
   * - Unsolved with no candidate
     - 2

``POST_RESULT_LIMIT`` in ``cq_pkg`` is the first row with ``k`` as large as it can be. It is
42 cycles in the shipped build, with ``k = 32``, and 20 in the reduced build, which has 12
variables, so ``k = 12`` there. The unit testbench checks the cycle count of every job
against this table (``make test TESTS=post,post_reduced``).

Flush and reset
^^^^^^^^^^^^^^^

A flush clears the engines' state and the valid flags of every stage in its cycle, and the
basis forgets its vectors. A result that would leave in the flush cycle is suppressed, and
a job given in the flush cycle is dropped. A job in the cycle after the flush is served as
usual. rst_n does the same asynchronously. Reset clears the state, the stage valid flags,
the head and next word flags, the pick count, the basis slot flags and rank, and the result
flag. The data registers have no reset and are read only under a valid flag.

Storage
^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Storage per engine, shipped build
     - Size
     - Bits
   * - Basis vectors
     - 32 x 80
     - 2,560
   * - Pivot indices
     - 32 x 7
     - 224
   * - Combinations of the vectors
     - 32 x 32
     - 1,024
   * - Residual and its combination
     - 80 + 32
     - 112
   * - Reduce stage (vector, pivot mask, combination)
     - 80 + 80 + 32
     - 192
   * - Candidate list
     - 32 x 8
     - 256
   * - Candidate mask and correction
     - 240 + 240
     - 480
   * - Pick words fetched, head and next words
     - 60 + 2 x 21
     - 102
   * - Pick stage (valid, check lanes, slot)
     - 1 + 25 + 5
     - 31
   * - Column stage (valid, check lanes, slot, vectors hit)
     - 1 + 25 + 5 + 32
     - 63

These registers hold parity-check columns, indices and combinations, not messages,
posteriors or priors, so they are not counted in the storage limit. The levels that the
jobs carry are held in the commit unit.

The combinations cannot be stored as a triangle. A vector's combination starts with its own
slot and the slots before it, but every later insert whose pivot bit it holds XORs in the
newer vector's combination, so any vector can come to combine any examined slot. A form
without that back-elimination would need a reduction that runs through the basis one vector
at a time.

Unit testbench
^^^^^^^^^^^^^^

The unit testbench (``dv/unit/post``) compares every result with an elimination written in
the testbench from the rules above. That model keeps an echelon basis keyed by each
vector's highest bit and tracks combinations as variable sets. It runs random legal tables,
residuals and levels on both sides with jobs back to back and apart, flushes and resets at
three points of a job, each followed by a job in the first cycle after, and directed cases
for a single detector explained by a data and by a measurement variable, equal levels, a
lower level at a higher index, a dependent candidate, a final round whose detector only a
measurement variable meets, and, in the shipped build, a case that the candidate limit
leaves unsolved.

Checkers
--------

Concurrent assertions live in bound checker modules under ``rtl/checkers``, listed in
``rtl/cq_checkers.f`` and used only in simulation.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Checker
     - Bound to
     - Assertion groups
   * - ``cq_ingest_checker``
     - ``cq_ingest``
     - ``tready`` low in reset and during a clear, high only with two free entries. The
       master holds a refused beat. No push into a full queue, no pop without a head, the
       head stable until popped, no events on a marker, staging never over two entries.
       No push and no head during a clear, and queue and staging empty after its flush.
       Round ends, short and long rounds as an independent count of the beats between
       ``tlast`` and the first beat's soft flag give them, and the framing registers equal to
       that count. Soft flags of entries as their first beats give them, markers hard. The
       round queue's level equal to its pushes and pops, the bin array's read pointer copy
       equal to the read pointer, the bins of a popped soft round equal to its bin beats,
       and no bin beat while a soft round waits in the staging.
   * - ``cq_regs_checker``
     - ``cq_regs``
     - ``pready`` low in reset, only in an access phase, ``pslverr`` only with ``pready``.
       The requester keeps setup, access and wait-state order. Table requests only in an
       access phase, responses only to a request. Soft clear and swap request are one-cycle
       pulses, and no soft clear while one is busy. A ring setting write while the ring is
       not idle gets ``pslverr``, a restart only on an accepted ring write while idle, an
       error clear only on a write of ERR_STATUS bit 6 that no new error meets. FEATURES
       reads the build options with bit 2 set, STATUS bits 5 and 6 follow the memory-3
       flags of the banks and bit 7 the active post-processor enable. ``irq`` follows
       status and enable.
   * - ``cq_cfg_tables_checker``
     - ``cq_cfg_tables``
     - A swap only while pending, the active bank stable outside a swap, pending and busy
       exclusive, refused never pending, no shadow write during a check or a pending swap,
       errors only on writes. The soft prior tables exchanged at a swap, the active table on
       ``cfg_core_active``, and a shadow entry changed only by a write to its own address.
       The active memory-3 flag on ``cfg_core_active`` and equal to whether the active
       table has a coupling-3 entry, the shadow flag equal to the checked table while a swap
       is pending, both flags exchanged at a swap, and the shadow flag changed only by a
       check or a swap. The post-processor settings 0 after reset, the active ones on
       ``cfg_core_active`` and STATUS, exchanged at a swap and stable outside it, and the
       shadow ones changed only by a POST_CFG write, to the value written.
   * - ``cq_store_checker``
     - ``cq_store``
     - Every request, write, fold and shift inside the window. A write-back only to a
       pending word, no accepted read of a pending word. On either side the capture block
       rises before any read after the shift, and no write follows such a read before the
       capture. A write-back of the retired round into its refilled slot lands while the
       bank is held and not in the capture cycle, and no channel word of a held bank is
       written. Only processor 0 writes rows of the newest round. One writer per posterior
       word, one per write port and bank, one reader per bank, one channel and one message
       writer per bank. One owner per bank, and reads only of owned banks. No read in a
       shift cycle. No fold into the slot being refilled, and the three fold elements of a
       cycle on one side and row in three different slots. The kept FRESH mask dropped by
       a soft clear's flush.
   * - ``cq_window_proc_checker``
     - ``cq_window_proc``
     - An accepted read enters r1 and nothing else does. The processor's own scoreboard
       (no read of its pending word, no write without a read, no word
       twice in one layer). One write-back per read of a layer, the message written at
       the start of write-back. ``issued`` once per start and ``drained`` after
       ``issued``, each within the build's phase latency. No syndrome read while the fold
       hold of its check bank is set, in that cycle or the one before. No more waiting
       finishes than the finish queue holds, one finish a cycle, every finish followed by
       write-back, and a finish never on an accumulator that is updated or written back in
       the same cycle. Edge slots written only when free and read only when full. The r3
       update and write-back never share an accumulator. Every variable and check-row read
       names a bank claimed at the phase start. A FRESH read of a soft measurement block
       only by the processor that builds the soft priors.
   * - ``cq_chain_seq_checker``
     - ``cq_chain_seq``
     - An independent copy of the window matches the flags, and no empty round or marker
       lies between two rounds of one experiment. Pops only at a shift. Retiring rounds
       and their fold flags, ``fold_live_3`` included, by the live-edge rule. Drain pulses
       at the capture points of the active bank kind, no Z capture owed set with a
       memory-3 bank, and the bank kind changed only while every started phase has drained.
       Every shift gives a store pulse and a retire push, with slots in arrival order and
       the store's soft flag from the entered round. Shifts only after the phase B barrier,
       phase starts in order. Empty rounds only under the flush rule, which needs a valid
       round or a marker in the copy, swaps only with an idle window and units. Credits in
       range and equal to the reservations, the copy and the reservations emptied by a soft
       clear flush apart from a kept transfer. During a clear no shift, no pop and no
       phase start after its first cycle. One flush per clear, only once every started
       phase has issued and drained, and the clear ends only after its flush with
       ``dma_seq_busy`` low.
   * - ``cq_commit_checker``
     - ``cq_commit``
     - Drain pulses only for queued descriptors. Each capture after its drain pulse and
       the syndrome copy, of the right bank, X after Z, and after the drains of every
       processor that writes its side (with a memory-2 bank in the shipped build the last
       processor's drain of the phase that works the side, otherwise the phase B drains of
       the two oldest processors). The retired X bank held until its capture, the Z bank
       only with a memory-3 bank and until its capture, and no bank held without a retired
       round that owes it. No shift with a memory-2 bank while the
       newest round owes its Z capture or its slot is held, and none with a memory-3 bank
       while it owes its copy or a fold-owed bit is set. Fold-owed bits of one round per
       side, each clear within ``FOLD_OWED_LIMIT`` cycles, and the fold hold equal to the
       live targets of the round that owes it. Every fold from a captured round's walk into
       its live target, before its target slot is reused and into a held target once its
       round has left, the elements of a cycle in different slots. No syndrome read of a
       bank while a fold into it is pending. Results in retire order, after both captures
       and walks, held until taken or flushed. No hold, held bank or result after a soft
       clear's flush, no fold after it, and the history restarts there.
   * - ``cq_obs_frame_checker``
     - ``cq_obs_frame``
     - Feed-forward transfers and records held until taken. Room in both queues whenever a
       push is wanted, the record queue within its depth. One transfer per result, at most
       five records per result, credits returned only for queued results. Abort transfers
       carry no flips and no final flag, and each taken transfer returns one credit.
       During a soft clear no result taken, nothing formed and no record offered, and after
       its flush the unit idle with an empty record queue. An unsolved side always
       post-processed, the flags of a round and fault record equal to its result's, none in
       an end or error record, and the side events equal to the flags of a taken round and
       0 otherwise.
   * - ``cq_fifo_checker``
     - ``cq_fifo_ctrl``
     - Bound to the pointer control of every queue, the round queue included. No push when
       full, no pop when empty, the level within the depth and counting every push, the
       free count equal to the depth less the level, and after a clear an empty queue or
       only the kept head.
   * - ``cq_result_dma_checker``
     - ``cq_result_dma``
     - Ports closed in reset, address and beat held until ready, whole-record bursts inside
       one page, beats only after their burst is issued, at most four bursts between
       address handshake and response. Buffer occupancy within 16, unbound within the
       occupancy, write and bind pointers equal to the read pointer plus those counts,
       bound records covered by records in flight. Burst queue pointers, count, records in
       flight equal to the queue's sum, busy level. Bursts only in the running state outside
       a clear, within the limit and settled, and in the running state the issue pointer
       ahead of the tail by the records in flight. The tail frozen in the error states, the
       error state entered on a failing response, unbound records gone after a discard,
       issuing resumed only with no burst owed, restart only while idle, counts in range.
   * - ``cq_chain_props_checker``
     - ``cq_top``
     - Results, transfers and round and error records in entry order, each exactly once,
       end records after final rounds, results owed within the feed-forward credits. Window
       flags equal to an independent copy, no live edge between two experiments, aborted
       rounds cleared, folds, residual copies and captures on the committing round's own
       slots, empty rounds only behind the end of an experiment while the window holds a
       valid round or a marker, and a final round with idle input committed within
       ``WINDOW * 320`` cycles. The fold hold naming the live targets of the round that
       owes it, every fold of that round landing while its target is held, a hold cleared
       within ``2 * (BLOCK_ROWS + 4)`` cycles of its side's capture, captures only after the
       drains of every processor that writes the side, and the retired round's banks
       refused until their captures. A soft clear flushed within ``CLEAR_FLUSH_LIMIT`` cycles of
       its request, the window, commit queue and frame unit empty after the flush apart from
       a kept transfer, and no result, record or transfer after it without an entry after
       it. Every read that a processor issues joins rounds of one experiment. All but the
       last are proven in :doc:`formal`.
   * - ``cq_bin_buffer_checker``
     - ``cq_bin_buffer``
     - Soft entries in distinct slots, at most one entry matched by a request, entries moved
       one older at a shift and held between shifts, and emptied by a soft clear. The hit
       flag and a zero word following the match, the bins loaded for a soft round known,
       and the hit and every lane of the prior equal to a copy of the four newest rounds.
   * - ``cq_boundary_props_checker``
     - ``cq_top``
     - Every read joins valid, uncaptured rounds of one experiment and passes no pending
       write-back. Every write follows a read owed a write-back and lands in its own round,
       before that round's capture, and check rows are written only to rounds that the
       layer read. A capture follows every write-back of its bank, and no access reaches a
       captured round. No write lands in a captured bank before the next read of it, except
       after a capture that follows the shift, once the new round has read the bank. Folds
       stay in the committing round's experiment, and no layer takes a syndrome while a fold
       to it is owed. The new round's Z bank is written only after the
       old round's Z capture. The scoreboard equals the reads owed a write-back. A FRESH
       read of a soft measurement block is processor 0's, from a layer at position 0, and
       finds its own round's bins.
   * - ``cq_post_checker``
     - ``cq_post``
     - Jobs only on an idle side and with a nonzero residual, their fields held while busy,
       busy after a job and only with one. One result per job within
       ``POST_RESULT_LIMIT`` cycles. A correction only on candidates, and a solved one that
       gives the job's residual through H0 (the checker's own product). An unsolved result
       with no correction, and only after 32 candidates or all of them. No result in a flush
       cycle and no busy side after it. Its ``FORMAL`` branch gives the same rules as
       immediate assertions, which no proof task reads yet.
   * - ``cq_axi_master_checker``
     - ``cq_result_dma``
     - ``awvalid``, ``wvalid`` and ``bready`` low in reset, ``bready`` high out of it. Every
       burst of 1 to 4 records (``awlen`` 3, 7, 11 or 15) with ``awsize`` 3, INCR, ID 0 and
       the fixed cache and protection bits, inside one 4 KiB page and inside the ring of
       ``regs_dma_ring``. At most four bursts from address handshake to response, no
       response without a burst in flight, no W beat beyond what accepted addresses owe,
       ``wlast`` exactly on the last beat, all strobes set, and address and W payloads held
       until ready.

The binds are grouped by area in ``cq_binds_common.sv``, ``cq_binds_frontend.sv``,
``cq_binds_store.sv``, ``cq_binds_proc.sv``, ``cq_binds_chain.sv``, ``cq_binds_dma.sv``,
``cq_binds_axi.sv``, ``cq_binds_props.sv``, ``cq_binds_boundary.sv`` and ``cq_binds_post.sv``. The RAM wrappers, reset synchronizer and prior lookup have no checker of
their own.

