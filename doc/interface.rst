Interface
=========

The block has one clock, one reset, a syndrome stream in, a feed-forward stream out, an
AXI4 write master for records and an APB4 register port. This page gives everything that
can be seen at these ports, and it is the document to verify from. The decoded values
themselves are defined in :doc:`decoder`.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 480 MHz clock, every port is synchronous to its rising edge
   * - ``rst_n``
     - in
     - 1
     - reset, active low, asserted asynchronously and released through a two-flop synchronizer
   * - ``s_axis_tdata``
     - in
     - 64
     - syndrome beat
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - stream handshake
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a round, on the third beat of a hard round and the 13th of a soft round
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``apb_pwdata``, ``apb_prdata``
     - in, out
     - 32
     - write and read data
   * - ``apb_pstrb``
     - in
     - 4
     - byte strobes, honoured on read-write registers
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1
     - access completion and error
   * - ``m_axi_aw*``
     - out, ``awready`` in
     - 4 id, 40 addr
     - write address channel (``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``)
   * - ``m_axi_w*``
     - out, ``wready`` in
     - 64 data, 8 strobe
     - write data channel
   * - ``m_axi_b*``
     - in, ``bready`` out
     - 4 id, 2 resp
     - write response channel
   * - ``ff_valid``, ``ff_ready``
     - out, in
     - 1
     - feed-forward handshake
   * - ``ff_payload``
     - out
     - 98
     - ``cq_ff_payload_t``, see below
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high

Port timing
~~~~~~~~~~~

Every port but ``clk`` is timed against ``core_clk`` (2,083 ps), with its delays counted from
the arrival of the clock at one register inside the block rather than from the clock pin.
A placed block has its neighbours' registers on the same balanced tree as its own, so the
clock edge reaches them at about the time it reaches the block's registers. The constraints
(``syn/cq_top.sdc``) take the first register of the reset synchronizer as that reference,
which synthesis names ``u_reset_sync.sync_q[0]$_DFF_PN0_`` (pin ``CLK``), and they refuse a
netlist whose synchronizer has no such register. A window processor laid out alone has no
synchronizer and takes the register whose name sorts first
(``drain_count_q[0]$_DFFE_PN0P_``).

.. list-table::
   :header-rows: 1

   * - Ports
     - Minimum delay
     - Maximum delay
     - Drive or load
   * - every input but ``clk``, ``rst_n`` included
     - 50 ps after the clock at the reference register
     - 625 ps after the clock at the reference register
     - driven by ``BUFx2_ASAP7_75t_R`` (pin ``Y``), the RVT buffer of the ASAP7 INVBUF library
   * - every output
     - 50 ps before the clock at the reference register
     - 625 ps before the clock at the reference register
     - 4 fF

The drive and load are those of a neighbouring ASAP7 block, whose port buffer is a
``BUFx2`` like the ones the layout places at this block's ports. The 4 fF stands for the
input of such a buffer and about 20 um of signal wire at 0.17 fF/um. The budgets below hold
for that drive and load, so you must recompute them for a weaker driver or a heavier load.

A clock uncertainty of 50 ps applies to setup and hold on every path, the port paths
included. With it, an input may change from 50 ps after the clock reaches the reference
register and must be stable 625 ps after it. An output keeps its previous value until the
clock reaches the reference register and is stable 1,408 ps after it. ``apb_pready`` and
``apb_pslverr`` follow ``apb_psel`` and ``apb_penable`` through logic alone, as APB allows,
so these paths must fit in the 783 ps between the two budgets. No other output depends on
an input in the same cycle.

When you place the block in a chip, count the delays of the neighbouring blocks from the
clock at their own registers in the same way. The 50 ps uncertainty is the whole allowance
for jitter and for the skew between the reference register and those registers, so the
budgets hold while the two together stay within 50 ps. The layouts of ``make pnr`` time each
corner with that corner's own arrival at the reference register, and they report the routed
clock latency range at each corner, which the README gives. Synthesis times an ideal clock,
where the reference changes nothing, so it counts the delays from the clock pin.

``rst_n`` drives only the two registers of the reset synchronizer, whose reset it asserts
asynchronously. A release inside the input window of the table reaches ``rst_n_sync`` at the
second rising edge after it. You can release ``rst_n`` at any other time as well, and the
block then leaves reset two or three edges later. Before placement the paths from
``rst_n`` and ``rst_n_sync`` to the asynchronous clears of the registers are not timed,
because the reset tree is only buffered in the layout. The layout times recovery and removal
of the synchronized reset at every register. The outputs ``s_axis_tready`` and
``m_axi_bready`` and the record handshake inside the block also depend on ``rst_n_sync``,
and these paths are timed at every step.

Syndrome stream
---------------

A hard round is three 64-bit beats with ``tlast`` on the third. The three beats form one
192-bit payload, with beat 0 in bits 63:0. The layout in the shipped build is:

.. list-table::
   :header-rows: 1

   * - Payload bits
     - Field
   * - 15:0
     - round sequence number
   * - 16
     - first round of an experiment
   * - 17
     - final round of an experiment
   * - 18
     - soft round (Soft rounds below)
   * - 31:19
     - reserved, write 0
   * - 111:32
     - 80 X syndrome bits, check ``b * 16 + t`` at bit ``32 + b * 16 + t``
   * - 191:112
     - 80 Z syndrome bits

In the reduced build (8 checks per side) the X syndrome takes bits 39:32 and the Z syndrome
bits 47:40, with check ``b * 4 + t`` at bit ``32 + b * 4 + t`` of its side, and the bits above
are reserved.

Soft rounds
~~~~~~~~~~~

Bit 18 of the payload marks a soft round, which carries a 3-bit reliability bin for every
measurement variable beside the raw outcomes. A round with bit 18 clear is a hard round and
is decoded exactly as before. A soft round is the three beats above followed by ten bin
beats, 13 beats in all with ``tlast`` on the 13th. Bin beat ``n`` (beat ``3 + n`` of the
round) forms bits ``64n + 63 : 64n`` of a 640-bit bin payload. The bin payload holds
4-bit nibbles, nibble ``i`` at bits ``4i + 3 : 4i``, with the bin in the low three bits and
the top bit reserved and ignored.

The bins are in measurement-variable order. Nibble ``(c - 10) * 16 + t`` of a side belongs
to variable ``t`` of measurement column block ``c`` (10 to 14). The X bins are nibbles 0 to
79 (beats 3 to 7) and the Z bins nibbles 80 to 159 (beats 8 to 12). The host places each
measurement's bin on the variable that its fault flips, which is the check of the same
index whenever the measurement circulants are identities. Bin 0 is the least reliable
reading, but the block gives no meaning to a bin beyond the soft prior table of
Registers (Soft prior window).

In the reduced build (4 measurement variables per side) a soft round is four beats. The X
bins are nibbles 0 to 3 of the fourth beat (bits 15:0) and the Z bins nibbles 8 to 11
(bits 47:32), with variable ``t`` of the measurement block at nibble ``t`` of its side.
The other bits of that beat are reserved.

The length of a round is checked against its own flag. A hard-flagged round of more than
three beats is a long round, and a soft-flagged round with ``tlast`` before its 13th beat
is a short round and one without ``tlast`` on its 13th beat a long round, with the rules of
:doc:`decoder` (Ingest). Hard and soft rounds may be mixed in any order, also within one
experiment. Detection events come from the outcome bits of every round alone, so the bins
never change a syndrome.

The syndromes are raw measurement outcomes. The block forms the detection events. A round
that breaks the rules of :doc:`decoder` (Ingest) aborts its experiment, and the block
never stalls the stream for it.

``s_axis_tready`` is low while the block is in reset, while a soft clear runs, and while the
16-entry round queue cannot take two more entries beyond those already accepted. Accepted
beats pass through two register stages before the queue. When the last beat of a round is
taken in cycle ``c`` and nothing is queued ahead of it, the round is at the head of the
queue from cycle ``c + 3``. At the nominal rate of one
round per 480 cycles the queue stays nearly empty, and ``tready`` stays high.

Feed-forward port
-----------------

One transfer leaves per committed round and one per aborted experiment, in commit order.
``ff_valid`` stays high with a stable payload until ``ff_ready`` is seen. The queue behind
the port holds four transfers. When it is full, the chain stops shifting, and after the
round queue fills, ``tready`` falls.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``experiment``
     - experiment number
   * - 31:16
     - ``seq``
     - round sequence number (the last good round for an abort)
   * - 47:32
     - ``flips[0]``
     - observable flips of side X in this round
   * - 63:48
     - ``flips[1]``
     - observable flips of side Z
   * - 79:64
     - ``frame[0]``
     - side X frame, the XOR of the flips of the experiment so far
   * - 95:80
     - ``frame[1]``
     - side Z frame
   * - 96
     - ``final_round``
     - this is the final round of the experiment
   * - 97
     - ``aborted``
     - the experiment was aborted, the flips are 0 and ``final_round`` is 0

Records
-------

A record is 32 bytes, written as four 64-bit words with word 0 at the lowest address.
Word 0 is the header and words 1 to 3 form a 192-bit body ``B``.

.. list-table::
   :header-rows: 1

   * - Header bits
     - Field
   * - 3:0
     - type: 1 round, 2 fault, 3 end, 4 error
   * - 7:4
     - part of a fault record: 0 X data, 1 Z data, 2 measurement
   * - 8, 9, 10
     - first, final, aborted
   * - 11, 12
     - post-processed X, post-processed Z
   * - 13, 14
     - unsolved X, unsolved Z
   * - 31:16
     - experiment number
   * - 47:32
     - round sequence number
   * - 51:48
     - error cause: 1 gap, 2 short round, 3 long round, 4 first round before the previous final
   * - other
     - 0

.. list-table::
   :header-rows: 1

   * - Record
     - Body
   * - round
     - ``B[79:0]`` residual X, ``B[159:80]`` residual Z, ``B[175:160]`` flips X, ``B[191:176]`` flips Z
   * - fault, part 0 and 1
     - ``B[159:0]`` data faults of side X (part 0) or Z (part 1)
   * - fault, part 2
     - ``B[79:0]`` X measurement faults, ``B[159:80]`` Z measurement faults
   * - end, error
     - ``B[15:0]`` frame X, ``B[31:16]`` frame Z, ``B[47:32]`` rounds committed in the experiment

Each committed round gives a round record and, while ``CTRL.fault_record_enable`` is set
at the round's commit, its three fault records. A round's records leave in the order round
record, fault parts 0, 1 and 2, and for a final round the end record. The fault records
repeat the round record's header fields apart from type and part. The end record carries
the final round's experiment and sequence numbers with only the final flag set. An aborted
experiment gets one error record when its marker reaches window position 11. It carries the
experiment number, the sequence number of the last good round (0 if there is none), the
abort flag and the cause. The end and error record bodies carry the frame and round count
of the table above. All header and body bits that this section does not name are 0. In the reduced build every field keeps its shipped bit position, and the
bits above the build's sizes are 0.

Bits 11 to 14 describe the post-processor's work on the round (:doc:`decoder`). A side's
post-processed bit is set when the active bank enables the post-processor and the side had a
nonzero residual after the commit walk. Its unsolved bit is set as well when no correction
was found, and the residual of the round record is then the residual that was left. A
solved side reports a zero residual, and its flips and fault records include the
correction. The bits are the same in the round record and the three fault records of a
round, and they are 0 in end and error records and whenever the active bank leaves the
post-processor off.

Record ring
-----------

Records are written into a ring in host memory. The ring starts at ``RING_BASE``, which is
aligned to 32 bytes, and holds ``2^RING_SIZE`` records, with ``RING_SIZE`` from 2 to 20.
Record ``i`` of the ring is at ``RING_BASE + 32 * i``. The host owns ``RING_HEAD``, the index
of the next record it will read, and the block owns ``RING_TAIL``, the index after the last
record it has written. Both count modulo the ring size, and only their low ``RING_SIZE``
bits are used. The ring is empty when they are equal. One record of the ring is always left
unused, so a ring of ``2^RING_SIZE`` records holds at most ``2^RING_SIZE - 1`` unread
records.

Write bursts
~~~~~~~~~~~~

Records leave in commit order. A burst carries 1 to 4 whole records, so ``awlen`` is
``4n - 1`` for ``n`` records. Every burst has ``awid`` 0, ``awsize`` 3 (8 bytes), ``awburst``
INCR, ``awcache`` 0011, ``awprot`` 000 and every ``wstrb`` bit set. ``bready`` is high
whenever the block is out of reset.

The block keeps an issue pointer beside ``RING_TAIL``. A burst is issued in the cycle that
``awvalid`` rises, and the issue pointer then advances past its records, so records in
flight count as used. A burst starts at the issue pointer and takes the oldest buffered
records that are not yet in a burst. Its limit ``L`` is the smallest of these:

* four records,
* the records left before the next 4 KiB boundary,
* the records left before the end of the ring,
* the free room, which is ``2^RING_SIZE - 1`` minus the records from ``RING_HEAD`` to the
  issue pointer.

With ``k`` such records buffered, the address is issued with ``n = L`` records when ``k``
is at least ``L``, and with ``n = k`` records when ``k`` is below ``L`` and the newest of
them is the last record of a committed round (for a final round, its end record) or the
error record of an aborted experiment. So a record never waits
for a later round's commit. Which of the two happens depends on when the records arrive, so
a result can leave in one burst or be split at any of its records, and a testbench should
accept every split that keeps to these rules. With no free room (``L = 0``) the DMA waits
for the host to move ``RING_HEAD``. After a burst is issued, the next one is issued three
cycles later at the earliest.

At most four bursts are in flight, counted from the cycle that the address is issued to the
write response, so at most four lie between an address handshake and its response. The W
beats of a burst follow in burst order, one beat per cycle while ``wready`` is high, and
they never wait for a record. They can start in the cycle after the burst's address is
first presented and do not wait for ``awready``, because an AXI4 slave may hold
``awready`` low until it sees ``wvalid``. Every valid stays high with a stable payload
until its ready is seen. ``bid`` is ignored, and a response must arrive only for a burst
whose last beat has been taken, as AXI4 requires.

An OKAY write response advances ``RING_TAIL`` past the burst's records, in issue order,
and sets ``IRQ_STATUS.record written``. The records written counter counts those records.
For a response handshaken in cycle ``c``, ``RING_TAIL`` changes at the end of cycle
``c + 1``, and the counter and the status bit at the end of cycle ``c + 2``.

With idle input after a final round and the post-processor off, the end record's burst
address is issued 3,668 to 3,669 cycles after the shift at which the final round entered the
window (``make test``, ``top_ring_flush_latency`` and ``top_ring_flush_latency_slow_bus``).
With the post-processor active on the final round, the address can come up to 64 cycles
later, the limit of the post-processor's added latency (``top_post_m3_flush_latency``
measured 3,659 to 3,671 cycles on a memory-3 code). The end record's write response
therefore arrives within the 12 x 320 = 3,840 cycles of use case 2 only when the bus takes
the burst's beats and returns its response within 171 cycles of the address with the
post-processor off, and within 107 cycles with it active. The second allowance is derived
from the first and the 64-cycle limit, and no test measures it. A slower bus moves the
response later by the same amount.

The buffer holds 16 records, four full bursts. The frame unit's record queue also holds
16, and the sequencer lets a round move into the oldest window position only while five
record places are free in that queue. The buffer takes records from the queue whenever it
has room, and it drains whenever the ring has room and the bus takes the beats. A full
ring therefore fills the buffer, then the queue, then stops the chain, and after the round
queue fills, ``tready`` falls. Nothing is lost. The host must read records and advance
``RING_HEAD``. Every write of ``RING_HEAD`` that frees room lets the DMA issue again, and
the chain resumes once records have left the queue.

Write errors
~~~~~~~~~~~~

A write response other than OKAY (SLVERR or DECERR) handshaken in cycle ``c`` sets
``ERR_STATUS.DMA response error`` and ``IRQ_STATUS.error`` at the end of cycle ``c + 1``.
``RING_TAIL`` is frozen at the record of the failed burst. The records of every burst in
flight at that moment, the failed one and one whose address is issued but not yet accepted
included, are dropped together. At the end of cycle ``c + 2`` the records dropped counter
counts them, and ``ERR_STATUS.records dropped`` and ``IRQ_STATUS.error`` are set again. The
buffered records not yet in a burst are discarded, counted and flagged in the same way at
the end of cycle ``c + 3``, and with none buffered nothing changes in that cycle. While the
error bit is set, every new record is taken from the record queue at once, dropped and
counted, and ``ERR_STATUS.records dropped`` is set with each drop. The later responses of
bursts issued before the error do not move ``RING_TAIL``, and their records are not counted
again. A later failing response sets ``ERR_STATUS.DMA response error`` and
``IRQ_STATUS.error`` again and drops nothing. The records dropped counter can therefore grow
by up to 17 in one cycle.

Software clears the error by writing 1 to ``ERR_STATUS`` bit 6. From then on new records
are buffered again, but the DMA issues no address until every burst issued before the
clear has returned its response, and none of those responses moves ``RING_TAIL``. Then the
issue pointer is set to ``RING_TAIL`` and issuing restarts there, so no record that was not
written is ever exposed to the host. A failing response that arrives before then enters the
error state again, and the records buffered since the clear are discarded and counted. A
bus error never stops the decoder, because records are dropped rather than held.

Ring settings
~~~~~~~~~~~~~

``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` may be written only while
``STATUS.ring idle`` is set, which means no record is buffered and no burst is in flight. The
test is made in the cycle that the write completes. A write at another time, or a
``RING_SIZE`` value outside 2 to 20 with byte 0 strobed, completes with ``pslverr`` and
changes nothing. An accepted write of any of the three sets ``RING_TAIL`` and the issue
pointer to 0, and the host should then write ``RING_HEAD`` to 0 as well. A record that the
DMA takes in the cycle of the write is the first record of the new ring. The error state
is kept. After reset ``RING_SIZE`` is 0, which leaves no room, so software must set up the
ring before it sets ``CTRL.enable``. ``RING_HEAD`` may be written at any time. A value that
frees room is used by the burst decisions from the second cycle after the write completes,
and a value that claims more records than were written gives undefined ring contents.
The host must advance ``RING_HEAD`` past every record that it has read, not only at the end
of a round's records. A round with fault records gives four records, and a final round
five, more than a ring of ``RING_SIZE`` 2 can hold unread, so a host that waits for whole
rounds would stop the chain.

Registers
---------

Registers are 32 bits wide. The register block decodes a registered copy of the address, so
every access has wait states: one for the control, status, ring and counter registers and
for unmapped addresses, two for the table space (CODE_DIM to POST_CFG and the three
windows), and four for a table-space write whose strobes are not all set. Software and
testbenches should rely only on ``pready``. Reserved bits read 0. An access to an unmapped address completes with ``pslverr`` and
reads 0. A read returns the value that the register holds in the cycle before ``pready`` is
high. A write to a read-only register completes without ``pslverr`` and changes nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value 0 unless given)
   * - 0x000
     - ID
     - RO
     - 0x4351_0100
   * - 0x004
     - CTRL
     - RW
     - [0] enable, [1] fault_record_enable, [2] swap_req (write 1, reads 0), [3] soft_clear (write 1, reads 0)
   * - 0x008
     - STATUS
     - RO
     - [0] swap pending, [1] window empty, [2] clear busy, [3] table check busy, [4] ring idle, [5] active bank is memory-3, [6] shadow bank is memory-3 (Table swap), [7] active bank enables the post-processor
   * - 0x00C
     - CODE_DIM
     - RW, shadow
     - [2:0] block rows, [11:8] data blocks, [18:16] measurement blocks, [28:24] observables. Block rows and observables are not used by the block, which uses every valid entry and observable row as written
   * - 0x010
     - NORM
     - RW, shadow
     - [3:0] normalization in eighths, reset 8
   * - 0x014
     - PRIOR_CLASS
     - RW, shadow
     - class of column block ``c`` at bits ``2c+1:2c``
   * - 0x018
     - PRIOR_X
     - RW, shadow
     - value of class ``n`` (6-bit signed) at bits ``8n+5:8n``
   * - 0x01C
     - PRIOR_Z
     - RW, shadow
     - as PRIOR_X
   * - 0x020
     - STRENGTH_LO
     - RW, shadow
     - strength of position ``n`` (4-bit signed) at bits ``4n+3:4n``, n = 0..7
   * - 0x024
     - STRENGTH_HI
     - RW, shadow
     - positions 8..15
   * - 0x028
     - POST_CFG
     - RW, shadow
     - [0] post-processor enable, [13:8] threshold 1, [21:16] threshold 2, [29:24] threshold 3 (Post-processor settings)
   * - 0x030
     - ERR_STATUS
     - W1C
     - [0] gap, [1] short round, [2] long round, [3] first round before final, [4] dropped round, [5] table refused (Table swap), [6] DMA response error, [7] records dropped
   * - 0x034
     - IRQ_STATUS
     - W1C
     - [0] error, set when any ERR_STATUS bit is set, [1] record written
   * - 0x038
     - IRQ_ENABLE
     - RW
     - as IRQ_STATUS
   * - 0x040
     - RING_BASE_LO
     - RW, ring idle
     - [31:5] ring base address bits 31:5
   * - 0x044
     - RING_BASE_HI
     - RW, ring idle
     - [7:0] ring base address bits 39:32
   * - 0x048
     - RING_SIZE
     - RW, ring idle
     - [4:0] log2 of the ring size in records, 2 to 20
   * - 0x04C
     - RING_HEAD
     - RW
     - record index written by the host
   * - 0x050
     - RING_TAIL
     - RO
     - record index advanced by the block
   * - 0x054
     - FEATURES
     - RO
     - [0] soft rounds supported, [1] coupling memory 3 supported, [2] post-processor supported, [7:4] largest coupling memory; reads 0x0000_0037
   * - 0x080 + 4n
     - counters
     - RO
     - n = 0 rounds queued for the window (those that the checks of Ingest in :doc:`decoder` do not drop), 1 rounds committed, 2 experiments ended, 3 experiments aborted, 4 gaps, 5 short rounds, 6 long rounds, 7 dropped rounds, 8 records written, 9 records dropped, 10 largest slot time in cycles, 11 post-processed sides, 12 unsolved sides; 32 bits, saturating
   * - 0x400
     - CIRC window
     - RW, shadow
     - see below
   * - 0x800
     - OBS window
     - RW, shadow
     - see below
   * - 0xC00
     - SOFT window
     - RW, shadow
     - see below

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

The ingest decides each of its events on one beat of a round. A gap, an early first round
and a dropped round are decided on the round's first beat, where a first round also takes a
new experiment number. A short or long round is decided on the beat that shows it (the beat
with an early ``tlast``, or the last beat of the flagged length without ``tlast``), and a
queued round on its last beat. For a deciding beat handshaken in cycle ``c``, counters 0 and
4 to 7, ``ERR_STATUS`` bits 0 to 4 and, for an error, ``IRQ_STATUS.error`` change at the end
of cycle ``c + 3``. An event stays counted when a soft clear then drops its round, and a
beat handshaken in the cycle that completes the CTRL write of a soft clear decides nothing.

The circulant window holds one word per side, block row and issue position, at offset
``0x400 + 4 * ((side * 8 + row) * 16 + position)``. Rows 0 to 4 and positions 0 to 9 are
used. The others read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - shift
   * - 7:4
     - column block, 0 to 9 data, 10 to 14 measurement
   * - 9:8
     - coupling index ``k``, selecting H0, H1, H2 or H3
   * - 31
     - valid

The observable window holds, for side ``s`` and observable ``o``, the 160-bit row in five
words at ``0x800 + 4 * ((s * 16 + o) * 8 + w)``, with bits ``32w + 31 : 32w`` of the row in
word ``w``. Words 5 to 7 of each row read 0 and ignore writes.

Soft prior window
~~~~~~~~~~~~~~~~~

The soft prior window holds, for side ``s`` and bin ``n``, the 6-bit signed prior that a
measurement variable of a soft round takes when its bin is ``n``, in bits 5:0 of the word
at ``0xC00 + 4 * (s * 8 + n)``. Bits 31:6 read 0 and ignore writes. The window is part of
the shadow bank, so it is written and read back like the other tables and swaps with the
bank. Both tables are 0 after reset. Words from ``0xC40`` to ``0xFFC`` read 0 and ignore
writes.

Post-processor settings
~~~~~~~~~~~~~~~~~~~~~~~

``POST_CFG`` is part of the shadow bank. It is written and read back like the other shadow
tables, swaps with the bank, and is 0 after reset, so the post-processor is off until you
swap in a bank that enables it. A bank with the enable clear decodes bit for bit as it
would without the post-processor, with the same slot times. The three thresholds are unsigned 6-bit
values. A variable's level is the number of thresholds that the magnitude of its posterior
reaches, and the post-processor takes its candidates in order of level (:doc:`decoder`).
The tests and accuracy runs use thresholds 4, 8 and 16, which with the enable is
``POST_CFG`` = 0x1008_0401. ``STATUS`` bit 7 is the enable of the active bank.

The post-processed sides counter (n = 11) and the unsolved sides counter (n = 12) count the
flags of bits 11 to 14 of the round records. A round adds 0, 1 or 2 to each, in the cycle
that the commit unit hands its result to the frame unit, like the rounds committed counter.

Table swap
~~~~~~~~~~

Software writes the shadow bank and then writes ``CTRL.swap_req``. The block checks the
shadow bank while ``STATUS.table check busy`` is set, which is from the cycle after the
write until the outcome is known, so the first STATUS read after the request shows it. It refuses the bank and sets
``ERR_STATUS.table refused`` when any row has a valid entry after an invalid one, more than
48 valid entries on one side (H0 to H3 together), a column block outside ``CODE_DIM``, two
entries with the same coupling index and column block, or a slot-time bound over 320 cycles
(Slot-time bound below). Every coupling index from 0 to 3 is accepted. A row holds at most
10 entries of any kind, because the window has 10 positions, and the check does not test
the split of a check row into at most 8 data and 2 measurement entries, which is a rule for
the code. A refused bank leaves ``STATUS.swap pending`` clear and the active bank in use.
The order of the entries in a row is not refused and never changes the result, but it
changes the slot time and so the bound. A bank that passes sets ``STATUS.swap pending``.
The pending swap binds to the next round with the first flag that reaches the head of the
round queue, and takes effect as :doc:`decoder` describes. The round waits until no valid
round is left in the window, the commit unit is idle, the post-processor has no job, and no
correction fold of a retired round is owed, so the enable and the thresholds change only
with the bank and never under a round that uses them. After the swap the shadow bank
holds the previous active tables.

A bank with a valid entry of coupling 3 is a memory-3 bank. The check records this flag for
the shadow bank when the bank passes, and the flag moves with its bank at a swap.
``STATUS`` bit 5 is the flag of the active bank. Bit 6 is the flag that the last passing
check recorded for the shadow bank, and after a swap it is the flag of the previous active
bank. A write to the shadow bank or a refused check leaves bit 6 unchanged, so it describes
the shadow tables only while ``STATUS.swap pending`` is set. Both bits are 0 after reset.

Slot-time bound
~~~~~~~~~~~~~~~

The processors must finish a slot within the 320-cycle flush interval. The check bounds the
slot time of the shadow bank from its rows and refuses the bank when the bound exceeds 320
cycles, so every accepted bank meets the interval. You can compute the bound as follows
before you request a swap.

A layer is one row of one side at one check offset (0 to 2). Its entry with coupling ``k``
and column block ``b`` reads the word ``(offset + k, b)``. A phase walks the rows in
ascending order and, within a row, the offsets 1, 0, 2 in phase A and 2, 1, 0 in phase B.
The bound takes this walk for each side and phase twice: once counting every valid entry,
and once counting only the entries with ``offset + k`` at most 2, which are those of the
oldest processor. A layer without a counted entry is skipped. For each counted layer ``L``
after the first, ``P`` is the counted layer before it and ``Q`` the one before ``P``, and
``n(X)`` is the number of counted entries of a layer ``X``.

* An entry of ``L`` depends on ``P`` when a counted entry of ``P`` reads the same word.
  With ``s`` such entries and ``u = n(L) - s``, the wait ``W(L)`` is ``max(0, 4 - u)``. When
  a skipped layer lies between ``P`` and ``L`` and ``s`` is not 0, ``W(L)`` is
  ``max(0, 4 + n(P) - n(L))`` instead.
* The backlog ``B(L)`` is ``max(0, n(P) - n(L) - W(L))``.
* The refused reads ``C(L)`` come from the first three entries of ``L`` in table order that
  do not depend on ``P``. For the ``i``-th of them (``i`` from 0 to 2) that reads the word of
  a counted entry of ``Q`` with write-back rank ``r``, the candidate is
  ``r + 4 - max(n(P), n(Q)) - i``. ``C(L)`` is the largest candidate, or 0 when none is
  above 0.

The write-back rank of a counted entry of ``Q`` is the number of counted entries of ``Q``
that come before it. An entry of ``Q`` is marked when a valid entry of the layer that
follows ``Q`` in the walk, skipped or not, reads the same word. A marked entry comes before
an unmarked one. Among entries with the same mark, the lower key comes first, and for equal
keys the lower table index. The key is the coupling and then the column block, with the
couplings taken in the order 3, 2, 1, 0 when the layer that follows ``Q`` has a higher
offset than ``Q``, and 0, 1, 2, 3 otherwise. The last layer of a walk (the last block row at
the phase's last offset) has no layer after it. None of its entries is marked, and its
couplings are ordered as if the walk went on at its first offset, which gives 0, 1, 2, 3 in
phase A and 3, 2, 1, 0 in phase B (3, 2, 1, 0 in both phases of the reduced build).

The first layer of a walk has no wait, backlog or refused read. The figure of a walk is 7
plus the sum over its counted layers of ``n(L) + W(L) + C(L) + B(P)``. A phase A walk of the
oldest processor's entries whose last counted layer sits at offset 2 adds ``3 + B`` of that
layer. The bound is the largest phase A figure of the four walks of phase A plus the largest
phase B figure. In the reduced build the offsets are 0 and 1, both phases take them in the
order 1, 0, and the oldest processor's entries have ``offset + k`` at most 1.

A memory-2 bank gets exactly this bound. A memory-3 bank gets three more terms per walk,
which count the waits that coupling 3 adds: reads that meet the neighbours' last writes at
a phase barrier, reads of the new round's bank held for the retired round's capture, and
layer finishes held for the retired round's folds. In what follows, ``F`` is the first
counted layer of a walk, ``G`` the second, ``n1 = n(F)``, ``n2 = n(G)``, and ``u2`` is the
number of entries of ``G`` that do not depend on ``F``. A walk with only one counted layer
has no ``G`` and takes ``n2 = u2 = 0``.

*Barrier wait.* Each walk is paired with neighbour walks of the same side in the other
phase. A walk over every entry is paired with the walk over every entry as its lower and as
its upper neighbour, and with the oldest processor's walk as its upper neighbour. The
oldest processor's walk is paired with the walk over every entry as its lower neighbour. In
the reduced build a walk over every entry has only the oldest processor's walk as its upper
neighbour. For a pair, ``N`` is the last counted layer of the neighbour walk, ``M`` the one
before it, and ``B`` the backlog ``B(N)``. An entry of ``F`` at offset ``o`` with coupling
``k`` reads the word of an entry of the neighbour at offset ``o'`` with coupling ``k'``
when the column blocks are equal and ``o' + k' + s = o + k + 3`` for the lower neighbour,
or ``o' + k' + s + 3 = o + k`` for the upper one, with 2 in place of 3 in the reduced
build. Here ``s`` is 1 when ``F`` is in phase A, because a shift lies between the two
phases, and 0 otherwise. With ``q(e)`` the number
of counted entries of ``F`` before entry ``e`` in table order, the wait of the pair is the
largest of these values, or 0 when none is above 0 or either walk has no counted layer:

* ``B + n(N) - 3 - n1``, for reads after ``F``,
* ``B - 3 - q(e)`` for each counted entry ``e`` of ``F`` that reads the word of a counted
  entry of ``M``,
* ``B + r - 2 - q(e)`` for each counted entry ``e`` of ``F`` that reads the word of a
  counted entry of ``N`` with write-back rank ``r``. The rank is defined as for ``Q``
  above, with the layer that follows ``N`` in the walk, or by the rule for the last layer
  when ``N`` is the last layer of its walk.

The barrier wait ``X`` of a walk is the largest wait of its pairs.

*Fold hold.* It applies to the oldest processor's walks on side Z in phase A and on side X
in phase B (in the reduced build also to the walks over every entry on side X in phase A
and side Z in phase B). With ``E`` the edge buffer depth of a processor (14 words, 8 in the
reduced build), the slack is the smallest of ``E - n1 - 4``, ``u2 - 4`` when ``u2 < n2``,
and ``n2 - 4 - max(0, n1 - 3)``, and 0 when that is negative. With one counted layer the
last term is negative, so the slack is 0. The hold is ``D - n1 - 6 - slack``, with ``D``
25 cycles for side Z and 30 cycles for side X (16 and 18 in the reduced build).

*Capture hold.* It applies to the walks over every entry on side X in phase A and on side
Z in phase B. With ``z`` the number of counted entries before the first counted layer at
offset 0, the hold is ``13 - z`` (``7 - z`` in the reduced build). A walk without such a
layer has none.

The hold ``H`` of a walk is the larger of the two, or 0. A walk without a counted layer
has no barrier wait and no hold, so it counts its figure of 7 alone. A phase A walk counts
its figure plus the larger of ``X`` and ``H``, and a phase B walk its figure plus ``X``. The
largest ``H`` of a phase B walk is a floor under the phase A part, so the bound is the
larger of the largest phase A count and that floor, plus the largest phase B count. The check refuses a memory-3 bank whose
bound exceeds 320 cycles, as it does a memory-2 bank. It takes about 30 cycles longer for a
memory-3 bank.

A bank that sets ``POST_CFG.enable`` adds the post-processor's terms to either bound. With
``A`` the phase A part and ``B`` the phase B part of the bound above (for a memory-3 bank,
``A`` is the larger of the largest phase A count and the floor), the bound is
``max(A + R, D) + max(B, F)``, with these constants in cycles:

.. list-table::
   :header-rows: 1
   :widths: 10 60 15 15

   * - Term
     - Meaning
     - Shipped
     - Reduced
   * - ``D``
     - Latest time after a shift at which the correction folds of the round that the shift
       retired have landed on both sides
     - 86
     - 46
   * - ``F``
     - Least phase B part, because the next shift waits for a correction walk that the end
       of phase A can release
     - 19
     - 13
   * - ``R``
     - Wait of phase B for a drain and the correction walk, where phase A layers finish on
       the correction's targets before the walk is released
     - 0
     - 16

For example, a bank with ``A`` = 20 and ``B`` = 18 in the shipped build has a bound of 86 +
19 = 105 cycles. The check still refuses a bound over 320 cycles and takes the same time as
for the bank with the enable clear.

Errors
------

.. list-table::
   :header-rows: 1

   * - Error
     - Effect
   * - sequence gap, short round, long round, first round before the previous final
     - the experiment is aborted, an abort transfer and an error record follow its last committed round, the error bit is set
   * - round without the first flag outside an experiment
     - the round is dropped and counted, ``ERR_STATUS.dropped round`` is set
   * - invalid table, or a slot-time bound over 320 cycles, at a swap request
     - no swap, ``ERR_STATUS.table refused`` is set
   * - AXI write response other than OKAY
     - ``ERR_STATUS.DMA response error`` is set, records are dropped as Write errors describes
   * - record dropped by the result DMA
     - ``ERR_STATUS.records dropped`` is set and the records dropped counter counts it

Every error event sets ``IRQ_STATUS.error``, even when its ERR_STATUS bit is already set,
so clearing ``IRQ_STATUS.error`` alone is enough to be told of the next error.

Reset and clear
---------------

The block has one clock domain, so ``rst_n`` resets all of it. Because reset drops every
valid at once, including an ``awvalid`` or ``ff_valid`` not yet taken and the W beats owed
to an issued burst, ``rst_n`` must be asserted together with the reset of the AXI4
interconnect and of the feed-forward consumer, as AXI4 requires of a reset. To empty the
block in the middle of traffic with the bus running, use the soft clear below. While reset
is asserted and for two cycles after its release (three when the release falls outside the
input window of Port timing), ``s_axis_tready``, ``ff_valid``,
``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_bready`` are low and ``apb_pready`` is low,
so no port accepts a transfer. Software must not start an APB access before reset is
released. In the first cycle after the synchronized release every port works. Reset clears
the control state, the registers and both table banks. The message, posterior and syndrome
arrays are not reset, and the column states make their contents unused.

The soft clear (``CTRL.soft_clear``) empties the chain but keeps the tables, the registers
and the counters. It runs in three steps:

#. From the cycle after the write, ``STATUS.clear busy`` is set, ``tready`` is low, no
   round enters the window, the DMA takes no record from the record queue, and the
   processors finish the phase that they are in. No new phase starts, and no new
   feed-forward transfer or record is formed. Transfers already queued are still presented
   and may be taken. The DMA decides a burst one cycle before ``awvalid`` rises, and it
   sees the clear only from the cycle after the write. A burst decided in the cycle of the
   write therefore raises ``awvalid`` in the cycle after it and is issued like any other,
   with the records that it took. No burst address rises from the second cycle after the
   write until ``STATUS.clear busy`` falls.
#. Once the processors have stopped, the window, the round queue, the partly received
   round in the ingest, the commit unit, the frame unit's record queue and the records in
   the DMA buffer that no issued burst needs are emptied in one cycle. The open experiment
   ends without a record or transfer, and the next round of the stream must carry the
   first flag (the experiment counter keeps counting). The frame unit's feed-forward queue
   is emptied too, apart from the transfer that ``ff_valid`` presents, which stays until
   ``ff_ready`` takes it.
#. The bursts already issued complete their W beats and B responses, because AXI4 does not
   allow an issued address to be abandoned. Their OKAY responses move ``RING_TAIL`` as
   usual. Once the flush is done and the last response has arrived, ``STATUS.clear busy``
   falls, and ``tready`` may rise from that cycle on.

Every beat taken up to the cycle of the write belongs to the cleared stream, so a round
whose last beat was taken by then is dropped with the clear. The stream must restart with
the first beat of a round, because the rest of a round that was cut off by the clear would
be taken as a new round. The records dropped by a soft clear are not counted and set no
error bit. The counters keep what they have counted. A round, an ended experiment or an
aborted one is counted when the commit unit hands its result to the frame unit, so it stays
counted when the clear then drops its transfer or records. A pending table swap stays
pending and binds to the next first round after the clear. A DMA response error that is
set stays set, so new records are still dropped until software clears it. A write of
``CTRL.soft_clear`` while a clear is running is ignored. The first two steps take at
most the time that the processors need to finish a phase, which the microarchitecture
states in cycles. The third step lasts as long as the bus takes to accept the owed beats
and return the owed responses.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - table window write while a swap is pending or the table check is busy
     - refused with ``pslverr``, not written
   * - swap request while a swap is already pending or a check is busy
     - ignored
   * - swap request while the first round of an experiment is already at the head of the round queue
     - the swap binds to that round if the check finishes before the round enters
   * - W1C write to ERR_STATUS or IRQ_STATUS in the cycle that sets the same bit
     - the bit stays set
   * - CTRL.enable cleared with rounds in the window
     - the chain stops at the next shift, and nothing is lost
   * - host write of RING_HEAD in the cycle that the block advances RING_TAIL
     - both take effect
   * - write of RING_BASE_LO, RING_BASE_HI or RING_SIZE while the ring is not idle
     - refused with ``pslverr``, not written
   * - write 1 to ERR_STATUS bit 6 completing in the cycle after the handshake of a failing write response
     - the bit stays set and the DMA stays in the error state
   * - write 1 to ERR_STATUS bit 6 completing in the cycle of the handshake of a failing write response
     - the bit is cleared, then set again at the end of the next cycle, and the DMA is in the error state again from then
   * - write of RING_BASE_LO, RING_BASE_HI or RING_SIZE in the cycle that the DMA takes a record from an empty buffer
     - the write is accepted, and the record is the first of the new ring
   * - soft clear while a swap is pending, or while a DMA response error is set
     - the swap stays pending, and the error stays set
   * - soft clear while the table check runs
     - the check finishes, and a bank that passes becomes a pending swap
   * - soft clear that reaches the sequencer (the cycle after the CTRL write completes) in
       the cycle that a pending swap would take effect
     - the clear wins, the banks do not swap, and the swap stays pending
   * - soft clear after a swap has taken effect while its first round still waits at the
       queue head (possible with ``CTRL.enable`` cleared)
     - the swap stays in effect (``STATUS.swap pending`` reads 0), and the round is emptied
       with the round queue
   * - soft clear written in the cycle that the DMA decides a burst
     - the burst's address rises in the cycle after the write, and the burst completes as
       issued
   * - soft clear while a feed-forward transfer is presented and not taken
     - the transfer stays presented until taken, and the clear does not wait for it
   * - soft clear while a committed round or abort marker waits for the frame unit, which
       is still forming the flips of the round before
     - the waiting result is emptied with the commit unit. It forms no feed-forward transfer
       or record, and the rounds committed and experiments aborted counters do not count it
   * - soft clear in the same CTRL write as a change of ``enable``
     - both take effect, and the clear runs whether or not the chain is enabled
   * - soft clear while the first round of an experiment waits at the head for a pending swap
     - the round is dropped, and the swap stays pending for the next first round
   * - counter read in the cycle that it increments
     - the read returns the value before the increment
