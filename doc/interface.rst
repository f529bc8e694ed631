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
     - last beat of a round, on the third beat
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

The result DMA is not built yet. Until it is, the AXI4 master keeps ``awvalid`` and
``wvalid`` low and ``bready`` low, and records are formed but not written.

Syndrome stream
---------------

A round is three 64-bit beats with ``tlast`` on the third. The three beats form one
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
   * - 31:18
     - reserved, write 0
   * - 111:32
     - 80 X syndrome bits, check ``b * 16 + t`` at bit ``32 + b * 16 + t``
   * - 191:112
     - 80 Z syndrome bits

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
at the round's commit, its three fault records. The fault records repeat the round
record's header fields apart from type and part. The end record follows the final round's
records and carries that round's experiment and sequence numbers with only the final flag
set. An aborted experiment gets one error record when its marker leaves the window. It
carries the experiment number, the sequence number of the last good round (0 if there is
none), the abort flag and the cause. All other header and body bits are 0.

Record ring
-----------

The result DMA is not built yet. This section gives the rules that it must follow, so that
software and tests can be written against them.

Records are written into a ring in host memory. The ring starts at ``RING_BASE`` and holds
``2^RING_SIZE`` records. The host owns ``RING_HEAD``, the index of the next record it will
read, and the block owns ``RING_TAIL``, the index after the last record it has written. The
ring is empty when they are equal.

Records leave in commit order, in bursts of up to four records (16 beats of 64 bits,
``awsize`` 3, INCR). A burst never crosses a 4 KiB boundary or the end of the ring. Its
address is issued only when all its records are in the block's record queue, so the write
data never waits for a record. At most four bursts are in flight, counted from the address
handshake to the write response.

The block keeps an issue pointer that advances when a burst's address is issued. The ring
is full when the issue pointer plus the next burst would reach ``RING_HEAD``, and the DMA
then waits. An OKAY write response advances ``RING_TAIL`` past the burst's records, in
issue order.

A write response other than OKAY sets ``ERR_STATUS.DMA response error``, freezes
``RING_TAIL``, and counts the records of every burst in flight as dropped. New records are
then dropped and counted until software clears the error bit. The DMA restarts issuing at
``RING_TAIL`` only after every burst issued before the error has returned its response, and
none of those responses moves the tail. A bus error never stops the decoder.

Registers
---------

Registers are 32 bits wide. The register block decodes a registered copy of the address, so
every access has wait states: one for the control, status, ring and counter registers and
for unmapped addresses, two for the table space (CODE_DIM to STRENGTH_HI and the two
windows), and four for a table-space write whose strobes are not all set. Software and
testbenches should rely only on ``pready``. Reserved bits read 0. An access to an unmapped address completes with ``pslverr`` and
reads 0.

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
     - [0] swap pending, [1] window empty, [2] clear busy, [3] table check busy
   * - 0x00C
     - CODE_DIM
     - RW, shadow
     - [2:0] block rows, [11:8] data blocks, [18:16] measurement blocks, [28:24] observables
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
   * - 0x030
     - ERR_STATUS
     - W1C
     - [0] gap, [1] short round, [2] long round, [3] first round before final, [4] dropped round, [5] table refused, [6] DMA response error, [7] records dropped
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
     - RW
     - [31:5] ring base address bits 31:5
   * - 0x044
     - RING_BASE_HI
     - RW
     - [7:0] ring base address bits 39:32
   * - 0x048
     - RING_SIZE
     - RW
     - [4:0] log2 of the ring size in records
   * - 0x04C
     - RING_HEAD
     - RW
     - record index written by the host
   * - 0x050
     - RING_TAIL
     - RO
     - record index advanced by the block
   * - 0x080 + 4n
     - counters
     - RO
     - n = 0 rounds accepted, 1 rounds committed, 2 experiments ended, 3 experiments aborted, 4 gaps, 5 short rounds, 6 long rounds, 7 dropped rounds, 8 records written, 9 records dropped, 10 largest slot time in cycles; 32 bits, saturating
   * - 0x400
     - CIRC window
     - RW, shadow
     - see below
   * - 0x800
     - OBS window
     - RW, shadow
     - see below

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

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
     - coupling index ``k``, selecting H0, H1 or H2
   * - 19:16
     - write-back position of this entry in its row, checked but without effect on the
       result or the timing
   * - 31
     - valid

The observable window holds, for side ``s`` and observable ``o``, the 160-bit row in five
words at ``0x800 + 4 * ((s * 16 + o) * 8 + w)``, with bits ``32w + 31 : 32w`` of the row in
word ``w``. Words 5 to 7 of each row read 0 and ignore writes.

Table swap
~~~~~~~~~~

Software writes the shadow bank and then writes ``CTRL.swap_req``. The block checks the
shadow bank while ``STATUS.table check busy`` is set, which is from the cycle after the
write until the outcome is known, so the first STATUS read after the request shows it. It refuses the bank and sets
``ERR_STATUS.table refused`` when any row has a valid entry after an invalid one, more than
48 valid entries on one side, a coupling index above 2, a column block outside
``CODE_DIM``, two entries with the same coupling index and column block, or write-back
positions that are not a permutation of 0 to count minus 1. The order of the entries in a
row and their write-back positions are not refused. They never change the result, and the
processors choose their own write-back order, so the order changes the slot time by a few
cycles only. A bank that passes sets ``STATUS.swap pending``. The pending swap binds to the next round with the first flag that
reaches the head of the round queue, and takes effect as :doc:`decoder` describes. After
the swap the shadow bank holds the previous active tables.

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
   * - invalid table at a swap request
     - no swap, ``ERR_STATUS.table refused`` is set
   * - AXI write response other than OKAY
     - ``ERR_STATUS.DMA response error`` is set (the DMA is not built yet)

Every error event sets ``IRQ_STATUS.error``, even when its ERR_STATUS bit is already set,
so clearing ``IRQ_STATUS.error`` alone is enough to be told of the next error.

Reset and clear
---------------

The block has one clock domain, so ``rst_n`` resets all of it. While reset is asserted and
for two cycles after its release, ``s_axis_tready``, ``ff_valid``, ``m_axi_awvalid``,
``m_axi_wvalid`` and ``m_axi_bready`` are low and ``apb_pready`` is low, so no port accepts
a transfer. Software must not start an APB access before reset is released. In the first
cycle after the synchronized release every port works. Reset clears the control state,
the registers and both table banks. The message, posterior and syndrome arrays are not
reset, and the column states make their contents unused.

The soft clear (``CTRL.soft_clear``) empties the chain, the round queue and the record
queue but keeps the tables and registers. It stops new AXI write bursts, drops records not
yet bound to a burst, and completes the W beats and B responses of bursts already issued
before it ends. A feed-forward transfer already presented is held until taken. While the
clear runs ``STATUS.clear busy`` is set and ``tready`` is low. The soft clear is part of
the result DMA work and is not built yet. Until it is, a write of ``CTRL.soft_clear`` has no
effect and ``STATUS.clear busy`` reads 0.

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
     - both take effect (the DMA is not built yet)
   * - counter read in the cycle that it increments
     - the read returns the value before the increment
