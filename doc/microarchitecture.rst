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
     - ``cq_cfg_tables.sv``, ``cq_cfg_slot_check.sv``
     - Shadow and active banks, table check and slot-time bound, swap, observable rows
   * - Prior unit
     - ``cq_prior.sv``
     - Combinational prior lookup for each processor's read, from the class table padded to
       16 column blocks
   * - Bin buffer
     - ``cq_bin_buffer.sv``
     - Bins of the rounds at positions 0 to 2, soft prior lookup for processor 0
   * - Message and posterior store
     - ``cq_store.sv``, ``cq_store_bank.sv``, ``cq_store_scoreboard.sv``,
       ``cq_store_state.sv``, ``cq_store_syndrome.sv``, ``cq_ram_1r1w.sv``,
       ``cq_ram_1r2w.sv``
     - 24 window banks, crossbar by bank tag, scoreboard, block states, syndromes
   * - Window processor (four instances)
     - ``cq_window_proc.sv``, ``cq_proc_pkg.sv``, ``cq_proc_walk.sv``,
       ``cq_proc_issue.sv``, ``cq_proc_read.sv``, ``cq_proc_check.sv``,
       ``cq_proc_writeback.sv``
     - Layer walk, circulant issue, memory refresh, check node, write-back
   * - Chain and termination sequencer
     - ``cq_chain_seq.sv``, ``cq_seq_phase.sv``
     - Window flags, shift decision, flush, abort clear, swap hold, phases, barriers,
       credits, soft clear
   * - Commit and residual unit
     - ``cq_commit.sv``, ``cq_commit_walk.sv``
     - Captures, residual syndromes, folds, fold-busy flags, results in retire order
   * - Observable and frame unit
     - ``cq_obs_frame.sv``, ``cq_obs_flips.sv``
     - Flips, frames, feed-forward queue, record formation and queue
   * - Result DMA
     - ``cq_result_dma.sv``, ``cq_ram_1r1w.sv``
     - Record buffer, burst formation, AXI4 write master, ring tail, write errors
   * - Top
     - ``cq_top.sv``, ``cq_reset_sync.sv``, ``cq_pkg.sv``
     - Wiring, reset synchronizer, shared definitions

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
     - pointers only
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
     - Swap pending and check busy levels, refused pulse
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

Each bank also holds a soft prior table per side, eight 6-bit entries indexed by the bin.
The soft window matches address bits 15:6 against 0xC00 and takes bit 5 as the side and
bits 4:2 as the bin, so addresses from 0xC40 to 0xFFC decode to no entry, read 0 and drop
writes. A landed write changes one entry of the shadow table, and the swap exchanges the
two tables in the same cycle as the rest of the bank. The active table drives
``cfg_core_active.soft_prior`` straight from its flops.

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
   * - Scalar settings (dimensions, norm, classes, priors, strengths), two banks
     - 2 x 161
     - 322
     - yes
   * - Soft prior tables, shadow and active
     - 2 x 16 x 6
     - 192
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
   * - ``commit_store_capture_bank``, ``store_commit_capture_faults``
     - Combinational sign bits of one bank, 0 for FRESH blocks
   * - ``commit_store_syn_slot``, ``store_commit_syn``
     - Combinational syndromes of both sides of one slot
   * - ``commit_store_fold``
     - XOR of a 16-bit mask into one syndrome row, lands at the clock edge
   * - ``commit_store_block_valid``, ``commit_store_block_slot``
     - Reads of the named bank are refused while valid

At its start pulse each processor claims the banks of the valid rounds that its phase can
read: positions ``3i`` to ``3i + 4`` (``2i`` to ``2i + 3`` in the reduced build), clipped to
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

The capture mask of FRESH blocks has one exception. At every shift the store keeps the
FRESH mask of the slot being refilled (``retired_fresh_q``), and a capture of that slot
uses the kept mask. This is what lets the X capture of the retired round follow the shift
that reuses its slot.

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
   * - ``commit_proc_fold_busy``
     - Level per side and slot, the first read of a layer on a busy check round waits
   * - ``bin_proc_prior``
     - Soft priors of the requested block in variable order, combinational in the request
       cycle, from the bin buffer for processor 0 and tied to 0 for the others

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
       queues up to two layers (``queue_q``) behind a found-layer register. The previous
       layer is the found one when it leaves in the same cycle, so the dependencies are
       registered with the found layer and its words.
   * - issue
     - I
     - ``choice_q`` drives the block request. The store answers in the same cycle. The
       block is rotated onto the check lanes, or replaced by the prior when FRESH, and the
       prior is scaled by ``8 - g`` for the refresh. The soft priors of a soft measurement
       block are rotated the same way into a register of their own (``soft_prior_r1_q``).
       The r1 registers load on every request, and ``valid_r1_q`` only on acceptance.
   * - r1
     - I + 1
     - Requests the check-message row from the r1 tag. A STALE block forms the new channel
       term and ``P - L`` apart, a FRESH block passes its prior the same way, and a CURRENT
       block passes ``P``. A FRESH soft measurement block passes its soft priors with
       ``P - L = 0``, and a STALE one passes ``P`` like a CURRENT block. For the old message each lane registers its sign, both minima
       (0 when the row is FRESH) and whether the entry is the row's index.
   * - r2
     - I + 2
     - Selects the old message's minimum, adds ``P - L``, the new channel term and
       ``-c2v_old`` with one saturation, writes L back for FRESH and refreshed STALE blocks,
       forms magnitude and sign, writes the edge buffer and notes the edge slot of the
       entry's rank for write-back. With the last entry the syndrome row is read.
   * - r3
     - I + 3
     - Registers the magnitude, sign and syndrome bits (``mag_r3_q``, ``sign_r3_q``,
       ``syndrome_r3_q``) and updates the layer's accumulator. With the last entry the
       parity is completed, the minima are scaled through a 16-entry table built from the
       normalization factor, and write-back is told that the layer is ready.
   * - write-back
     - I + 4 on
     - The message row is written with the first posterior. One posterior per cycle in
       rank order, ``P = sat7(v2c + c2v_new)``, rotated back. The slot, sideband and
       ``v2c`` of each write-back are looked up a cycle ahead. Each lane forms the sums
       with both minima of both accumulators, and the entry and the accumulator select
       pick among them last.

The r3 stage makes no store access, so the issue barrier waits for r1 and r2 of every read.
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
   * - R1 data (P, L, scaled prior)
     - 112 + 96 + 10
     - 218
     - no
   * - R1 strength, one copy per lane
     - 16 x 4
     - 64
     - yes
   * - R1 soft priors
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
   * - Walk queue, choice, edge free mask, counters
     - 
     - 
     - yes

The edge buffer has 14 entries, fewer than two layers of ten. A slot is taken at issue and
freed in the cycle that write-back reads it. Back-to-back layers of ten hold at most 13
slots when the next read asks for one, because the first write-back comes four cycles after
the previous layer's last read. A layer that opens while the layer two before it still has
three write-backs left finds 13 slots held as well, so no read waits for room.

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
   * - Fold busy
     - The first read of a layer waits while ``commit_proc_fold_busy`` is set for its
       check round. Later reads of an opened layer do not wait.
   * - Capture interlock
     - Reads of a bank named by ``commit_store_block_*`` are refused. This holds the new
       round's X bank at position 0 until the retired round's X capture.
   * - Issue barrier at the oldest position
     - ``issued`` waits until every layer opened on the check round at position 11 has
       written its message row. A shift right after the barrier sets that slot's rows
       FRESH, and a later message write would clear the flag of the new round.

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
by coupling index and then column block. The coupling order is ascending, and descending
when the next layer of the walk sits at a higher position (offset 0 of either phase in the
shipped build). Issue takes the lowest entry whose word is written back, so the entry order
of a row still moves the slot time by a few cycles.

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

The shuffled code of ``top_random_19`` comes within one cycle of the limit.

The issue stalls in these cases:

* the store refuses the read (pending word, also in the cycle of its write-back, or a blocked bank),
* no edge slot is free,
* at the first read of a layer, the accumulator is not free or its check round is fold-busy,
* the walk has not yet queued a live layer.

A start pulse comes one cycle after the shift or the phase B start decision, and the first
read follows four cycles after the start pulse. ``issued`` comes two cycles after the last
read of the phase, later if a layer at position 11 has not yet written its message.
Between the last read of one phase and the first read of the next on the slowest
processor there are therefore at least six idle cycles.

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
phases, every entry or those of processor 3), in five stages: the row select and the
walk's two previous live layers, the word comparisons and write-back keys, the counts, ranks
and first three reads, the three stalls, and the sums. The bound is known about 125 cycles
after the entry walk, so the check takes about 230 cycles.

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

Chain and termination sequencer
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port group
     - Meaning and timing
   * - ``seq_commit_retire_push``, ``seq_commit_retire``
     - Pulse one cycle after every shift with the round now at position 11, valid or not,
       and its ``fold_live_1`` and ``fold_live_2`` flags from the flags after the shift
   * - ``seq_commit_drain_z``, ``seq_commit_drain_x``
     - Registered pulses, one of each per slot, whether or not the round at position 11 is
       valid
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

Each position holds occupied, valid, first, final and abort flags with the cause,
experiment, sequence number and slot (``window_q``). ``cq_seq_phase`` holds the slot stage
(``stage_q``, A after a shift and B after the phase B start), the current phase, one
issue-wait bit per processor, one drain-wait bit per processor and phase, and the Z
capture owed (``z_due_q``). The drain pulses of a processor are counted against its older
open phase first.

A phase B start needs every processor's ``issued`` of phase A, every drain of the previous
phase B, and no Z capture owed. A shift needs all of these:

* ``CTRL.enable`` set, and no soft clear requested or running,
* stage B, every processor's ``issued`` of phase B, and every drain of phase A,
* no Z capture owed,
* ``commit_seq_shift_ready``,
* output credits when the round at position 10 is valid (and not cleared by an entering
  marker) or is a marker, one feed-forward credit out of 4 and five record credits out of
  16,
* something to shift in, which is a head that may enter or a flush shift.

``issued`` pulses of the deciding cycle count, so a shift can follow the last processor's
pulse in the same cycle. The Z capture owed is set by the drain that triggers the Z
capture when the round at position 11 is valid, and it holds the next start until the
commit unit shows ``commit_seq_shift_ready``.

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
when no position holds a valid round or a marker and the commit and frame units are idle.
``seq_cfg_swap`` follows one cycle later, in the cycle that the round may enter, and the
active bank changes at the end of that cycle, before the processors' start pulse.
``swap_done_q`` keeps the round free to enter and clears when a first round enters or at a
soft clear's flush. A soft-clear request in the cycle of ``seq_cfg_swap`` masks the pulse,
so the banks do not swap and the swap stays pending.

The drain pulses are derived from the processors' ``drained`` pulses as follows.

.. list-table::
   :header-rows: 1

   * - Build
     - Z capture
     - X capture
   * - shipped (``CAPTURE_Z_AFTER_A``)
     - processor 3's ``drained`` of phase A
     - processor 3's ``drained`` of phase B
   * - reduced
     - every processor's ``drained`` of phase B
     - the same cycle as Z

In the shipped build only processor 3 writes variables at position 11, so the Z capture
comes a phase early and the X capture can follow the next shift. In the reduced build the
span does not exceed the coupling memory, so processor 0 also writes position 3.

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

The store is not cleared. Once every started phase has drained, each read of the
processors has had its write-back, so no scoreboard bit is set. A round that enters a slot
later sets the slot's column blocks and check rows FRESH and writes its syndromes at its
shift, as after reset. A fold that leaves the commit walk in the flush cycle still lands,
in a slot that no round holds after the flush, and the walk sends none after it.

The time from the request to the flush is set by the longest phase of one processor,
because no phase starts after the request and the wait ends two cycles after the last
drained pulse. The bound below adds the stalls that the processor can meet at the largest
table of each build: 48 circulants per side and rows of ten in the shipped build, 8
circulants per side and rows of four in the reduced one.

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
   * - Wait of the first layer for the other side's write-back of the previous phase
     - 14
     - 8
   * - Walk stalls, one cycle per layer at most
     - 15
     - 4
   * - Commit unit, which the fold-busy flags and the capture interlock wait for: the rest of
       the older round's Z walk, its X drain, its X capture and its X walk. A walk takes
       N + 5 cycles (53 shipped, 13 reduced), and the X drain is processor 3's last
       write-back and drained pulse plus the registered drain pulse (16 shipped). The
       reduced build's X drain comes with its Z drain.
     - 123 (53 + 16 + 1 + 53)
     - 27 (13 + 0 + 1 + 13)
   * - Last write-back and the drained pulse
     - 15
     - 9
   * - Drained pulse to the flush cycle
     - 2
     - 2
   * - Total, request to flush (``CLEAR_FLUSH_LIMIT``)
     - 513
     - 94

``cq_pkg`` holds the total of each build, and the chain property checker asserts it on
every clear. The processor checker asserts the processor's own share of the table on every
phase, as the limits ``PROC_ISSUE_LIMIT`` (start pulse to ``issued``) and
``PROC_DRAIN_LIMIT`` (``issued`` or the previous ``drained`` to ``drained``). In the shipped
build these are 498 cycles, the rows up to the last read plus two, and 13 cycles, the last
write-back less those two. In the reduced build they are the latencies that the chain
proofs assume, 33 and 17 cycles (:doc:`formal`). The first is tighter than the reduced
table, which allows 85 cycles to ``issued``, so a reduced-build phase that issues later
fails its test. The commit unit never waits for the
frame unit here, because a shift needs the Z capture of the newest round, so the round
before it has already left the engine. After the flush the clear lasts as long as
``dma_seq_busy`` stays high, and with no burst in flight ``active`` falls two cycles after
the flush.

Commit and residual unit
------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port group
     - Meaning and timing
   * - ``commit_proc_fold_busy``
     - Set the cycle after a drain pulse for slots r + 1 and r + 2 of that side when the
       fold is live, cleared the cycle after the side's walk ends
   * - ``commit_obs_valid``, ``obs_commit_ready``, ``commit_obs_data``
     - One result per valid round and per marker in retire order, held until taken
   * - ``seq_commit_clear``
     - Soft clear from the sequencer, only ``flush`` is used

``commit_seq_shift_ready`` is high when the descriptor queue has fewer than four entries,
the newest descriptor's Z side has been captured (when it is valid), and no fold is still
pending into the newest descriptor's slot, which the next shift reuses. ``commit_seq_idle``
is high when no valid round or marker descriptor is queued and no result is offered. The
retired X bank is blocked from the cycle that a newer descriptor is queued until its X
capture.

The engine takes the head descriptor through these states in order.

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
   * - ``ENG_WAIT_Z``
     - Captures the Z signs once the Z drain has arrived and starts the walk
   * - ``ENG_WALK_Z``
     - Walks the Z table
   * - ``ENG_WAIT_X``
     - Captures the X signs once the X drain has arrived and starts the walk
   * - ``ENG_WALK_X``
     - Walks the X table
   * - ``ENG_EMIT``
     - Offers the result until the frame unit takes it
   * - ``ENG_RELEASE``
     - Pops the descriptor once both drains of its slot have been seen

The walk (``cq_commit_walk``) has an index stage, an entry stage, a mask stage and a fold
stage. It visits every entry of every block row of the side in table order, one a cycle,
and a row with no entry takes one cycle. H0 masks are XORed into the residual from the mask
stage, and H1 and H2 masks leave the fold stage into the rows of slot r + 1 and r + 2 when
``fold_live_1`` or ``fold_live_2`` is set. With N the sum over the five rows of the row's
count (at least 1), a side takes N + 5 cycles from its capture to the next step, 53 cycles
at 48 circulants. A valid round with both drains already seen takes 2N + 14 cycles in the
engine, 110 cycles at the largest configuration, if the frame unit is idle.

During a soft clear the unit runs on, since the processors still drain and the captures and
walks have to keep pace with them, but the frame unit takes no result. In the flush cycle
the descriptor queue, its drain flags and pointers, the engine, the walk pipeline and the
fold-busy counters return to their reset values. With an empty queue no bank is blocked.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Storage
     - Size
     - Bits
     - Reset
   * - Descriptor queue
     - 4 x 46
     - 184
     - pointers and drain flags only
   * - Faults
     - 2 x 240
     - 480
     - no
   * - Residual syndromes
     - 2 x 80
     - 160
     - no
   * - Fold-busy counters
     - 2 x 12 x 2
     - 48
     - yes

Observable and frame unit
-------------------------

The unit takes one result at a time (``obs_commit_ready`` is its idle state). For a valid
round ``cq_obs_flips`` requests the 32 observable rows, X first, one a cycle, and each
returned row is ANDed with the 160 data faults of its side and reduced to one flip bit. The
flips are ready 36 cycles after the result is taken. A marker skips this step. The unit
then pushes one feed-forward entry, updates the frame, and pushes the result's records one
a cycle in the order round (or error), fault parts 0 to 2, end.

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
     - 680
     - 680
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
     - with ``valid``, a valid soft round entered at the shift of the previous cycle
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
       not a measurement block of a soft round at positions 0 to 2
   * - ``bin_proc_hit``
     - bin buffer, checkers
     - the request names a measurement block of a soft round that the buffer holds

The round queue is one pointer and level control (``cq_fifo_ctrl``, the control that
``cq_fifo`` uses too) with two arrays on its addresses: the entries in ``cq_ram_1r1w`` and
the bins in ``cq_ram_1r1w_reg``, 16 entries of 480 bits, 7,680 bits in all. Both take every
push, markers and hard rounds included, so an entry and its bins always share one address.
The bin array is read at the read pointer in every cycle in which the queue holds an entry,
so that the pop, which the sequencer decides late in the cycle, drives no RAM pin. The bins
of a popped entry are therefore on ``ingest_bin_bins`` in the cycle after the pop, which is
the cycle in which the sequencer's shift reaches the store.

The bin array is the RAM wrapper ``cq_ram_1r1w_reg``, which registers its read. The
data is defined only in the cycle after a read, and not after a read of the word written in
the same cycle. The queue never reads such a word, because its two addresses meet only
when it is empty, when it does not read, or full, when it does not write. An array of up to
4,096 bits is a ``cq_ram_1r1w`` flop array with a register on its read, and a larger one tiles the ASAP7 register file macro
``fakeregfile_32x46`` (32 words of 46 bits, one read and one write port) across its width,
with every write mask bit set. The shipped bin queue takes 11
macros with 16 of their 32 words used and the top 26 bits of the last macro unused. The
reduced build's bin queue (16 x 24 bits) is flops. The macro model for simulation is in
``dv/models/``, and synthesis lint keeps the macro as a black box.

The bin buffer (``cq_bin_buffer``) has one entry for each of positions 0, 1 and 2, with the
physical slot and soft flag of its round and, for a soft round, the round's bins. At each
``seq_store_shift.valid`` the entries move one older, the entry of position 2 is dropped,
and entry 0 takes the shift's slot and soft flag. It takes ``ingest_bin_bins`` only when
``seq_store_shift.soft_round`` is set, and bins move on only behind a soft entry. The flush
of a soft clear clears every soft flag.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Register
     - Size
     - Bits
     - Reset
   * - Soft flag and slot (``entry_q``)
     - 3 x 5
     - 15
     - yes, to 0
   * - Bins (``bins_q``)
     - 3 x 480
     - 1,440
     - no

The lookup is combinational on processor 0's variable read request and, like the store's
read address, ignores its valid. A soft entry matches when its slot equals the request's
bank slot. The three positions always hold three different slots, so at most one entry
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
blocks take the same path as before. Processors 1 to 3 have the input tied to 0, because
they never read a FRESH block of a soft round.

``cq_bin_buffer_checker`` asserts that the soft entries hold distinct slots, that a
request matches at most one entry, that the entries move one older at a shift and hold
between shifts, that a soft clear empties them, that the hit flag and a zero word follow
the match, and that the bins loaded for a soft round are known. ``cq_boundary_props_checker``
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
       positions 8 to 10 is a first round
   * - ``seq_commit_drain_z``, ``seq_commit_drain_x``
     - sequencer, commit unit
     - capture triggers, one of each per slot. A memory-2 bank keeps the release 1.0 points.
       A memory-3 bank raises both in the same cycle, once processors ``NUM_PROC - 2`` and
       ``NUM_PROC - 1`` have both drained phase B (processors 2 and 3 shipped, 0 and 1
       reduced)
   * - ``commit_seq_shift_ready``
     - commit unit, sequencer
     - memory-2 bank: as in release 1.0. Memory-3 bank: fewer than four descriptors, the
       newest descriptor's syndromes copied (``ENG_SYN`` passed), and no fold-owed bit set.
       A memory-3 shift never waits for a capture
   * - ``commit_proc_fold_hold``
     - commit unit, processors
     - level per side and slot: the side's fold-owed bit is set and the slot is a live fold
       target (slot ``r + k`` with ``fold_live_k``) of the round ``r`` that owes it
   * - ``commit_store_fold``
     - commit unit, store
     - ``cq_syn_folds_t``: element ``k - 1`` XORs one row's H``k`` mask into slot ``r + k``
       of the walked side. The three elements of a cycle share side and row and name three
       different slots
   * - ``commit_store_block_valid``, ``commit_store_block_slot``
     - commit unit, store
     - per side, reads of the named bank are refused. Side X as in release 1.0. Side Z, with
       a memory-3 bank only, from the cycle that a newer descriptor is queued until the
       retired round's Z capture
   * - ``seq_store_clear``
     - sequencer, store
     - the soft clear (``cq_clear_t``); its flush drops the kept FRESH masks

Each side has one fold-owed bit in the commit unit. At every shift the bit is set if the
round retiring from position 11 at that shift has a live fold (``fold_live_1`` to
``fold_live_3``) and the walk of that side has not finished, and it clears when that walk
finishes, whether or not the walk wrote a fold. The flush of a soft clear and the reset
clear it. The bit replaces the fold-busy counters of release 1.0, for both bank kinds and
both builds.

A processor's layer finishes when its check node takes the syndrome bits of its check
round, which is the only point at which a layer uses the syndrome. A layer's finish waits
while ``commit_proc_fold_hold`` is set for its check bank. Its reads and its check-node
update do not wait, and the next layer's reads go on as far as the edge buffer and the
accumulators allow. Write-back of the held layer, and of every later layer, follows its
finish in layer order.

The commit walk takes one block row of a side a cycle with all of its entries: the H0
entries are XORed into the residual and the H1 to H3 entries into the three elements of
``commit_store_fold``, each only when its ``fold_live_k`` is set. The captures of a
memory-3 bank come in the same slot for both sides. The Z capture comes first and the X
capture follows without waiting for the Z walk, and the walks then run in order.

With a memory-3 bank the store keeps the FRESH masks of both sides of the slot that a
shift refills, and a capture of either side of that slot uses its kept mask.

Storage count
-------------

The storage table of :doc:`decoder` counts the store's arrays, the edge buffers, the
check-node accumulators, the prior, strength and normalization tables and the soft prior
tables, 128,740 bits against the limit of 131,072. The synthesis summary of ``make synth``
counts the arrays of the RAM wrappers and the soft prior tables among them (125,312 and 192
bits), and lists the bins apart. The accumulators and the other tables were counted from
the RTL.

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
       bin queue's level equal to the round queue's, the bins of a popped soft round equal
       to its bin beats, and no bin beat while a soft round waits in the staging.
   * - ``cq_regs_checker``
     - ``cq_regs``
     - ``pready`` low in reset, only in an access phase, ``pslverr`` only with ``pready``.
       The requester keeps setup, access and wait-state order. Table requests only in an
       access phase, responses only to a request. Soft clear and swap request are one-cycle
       pulses, and no soft clear while one is busy. A ring setting write while the ring is
       not idle gets ``pslverr``, a restart only on an accepted ring write while idle, an
       error clear only on a write of ERR_STATUS bit 6 that no new error meets. ``irq``
       follows status and enable.
   * - ``cq_cfg_tables_checker``
     - ``cq_cfg_tables``
     - A swap only while pending, the active bank stable outside a swap, pending and busy
       exclusive, refused never pending, no shadow write during a check or a pending swap,
       errors only on writes. The soft prior tables exchanged at a swap, the active table on
       ``cfg_core_active``, and a shadow entry changed only by a write to its own address.
   * - ``cq_store_checker``
     - ``cq_store``
     - Every request, write, fold and shift inside the window. A write-back only to a
       pending word, no accepted read of a pending word. The capture block rises before
       any read after the shift, and no write follows such a read before the capture.
       Only processor 0 writes rows of the newest round. One writer per posterior word,
       one per write port and bank, one reader per bank, one channel and one message
       writer per bank. One owner per bank, and reads only of owned banks. No read in a
       shift cycle, no fold into the slot being refilled.
   * - ``cq_window_proc_checker``
     - ``cq_window_proc``
     - An accepted read enters r1 and nothing else does. The processor's own scoreboard
       (no read of its pending word, no write without a read, no word
       twice in one layer). One write-back per read of a layer, the message written at
       the start of write-back. ``issued`` once per start and ``drained`` after
       ``issued``, each within the build's phase latency. No layer opens on a fold-busy
       round. Edge slots written only when free and read only when full. The r3 update and
       write-back never share an accumulator. Every variable and check-row read names a
       bank claimed at the phase start.
   * - ``cq_chain_seq_checker``
     - ``cq_chain_seq``
     - An independent copy of the window matches the flags, and no empty round or marker
       lies between two rounds of one experiment. Pops only at a shift. Retiring rounds
       and their fold flags in entry order. Every shift gives a store pulse and a retire
       push, with slots in arrival order. Shifts only after the phase B barrier, phase
       starts in order. Empty rounds only under the flush rule, which needs a valid round
       or a marker in the copy, swaps only with an idle window and units. Credits in range
       and equal to the reservations, the copy and the reservations emptied by a soft
       clear flush apart from a kept transfer. During a clear no shift, no pop and no
       phase start after its first cycle. One flush per clear, only once every started
       phase has issued and drained, and the clear ends only after its flush with
       ``dma_seq_busy`` low.
   * - ``cq_commit_checker``
     - ``cq_commit``
     - Drain pulses only for queued descriptors. Each capture after its drain and of the
       right bank, X after Z. The retired X bank blocked until its capture, the Z bank
       never. No shift while the newest round owes its Z capture. Fold targets busy the
       cycle after the drain and while folded, and every fold lands before its target slot
       is reused. Results in retire order, after both captures, held until taken or
       flushed. The history restarts at a soft clear flush.
   * - ``cq_obs_frame_checker``
     - ``cq_obs_frame``
     - Feed-forward transfers and records held until taken. Room in both queues whenever a
       push is wanted, the record queue within its depth. One transfer per result, at most
       five records per result, credits returned only for queued results. Abort transfers
       carry no flips and no final flag, and each taken transfer returns one credit.
       During a soft clear no result taken, nothing formed and no record offered, and after
       its flush the unit idle with an empty record queue.
   * - ``cq_fifo_checker``
     - ``cq_fifo``
     - No push when full, no pop when empty, the level within the depth and counting every
       push, and after a clear an empty queue or only the kept head.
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
       ``WINDOW * 320`` cycles. A soft clear flushed within ``CLEAR_FLUSH_LIMIT`` cycles of
       its request, the window, commit queue and frame unit empty after the flush apart from
       a kept transfer, and no result, record or transfer after it without an entry after
       it. Every read that a processor issues joins rounds of one experiment. All but the
       last are proven in :doc:`formal`.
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
``cq_binds_axi.sv`` and ``cq_binds_props.sv``. The RAM wrappers, reset synchronizer and prior lookup have no checker of
their own.

