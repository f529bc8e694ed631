Decoder
=======

The decoder keeps a window of twelve syndrome rounds and runs one iteration of layered,
normalized min-sum over the window each time a round enters. Four window processors share
the work. When a round has spent twelve slots in the window, its hard decisions are
committed as faults. This page defines the result bit for bit. The hardware may stall
anywhere, but it must produce exactly what the sequential schedule below produces, and
the reference model executes that schedule directly.

Sizes
-----

All sizes come from ``cq_pkg``. The shipped build is the only product build. The reduced
build exists for formal proofs and is selected by the macro ``CQ_REDUCED``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Shipped
     - Reduced
     - Meaning
   * - ``NUM_PROC``
     - 4
     - 2
     - window processors
   * - ``SPAN``
     - 3
     - 2
     - check rounds owned by one processor
   * - ``WINDOW``
     - 12
     - 4
     - positions in the window (``NUM_PROC * SPAN``)
   * - ``CIRC``
     - 16
     - 4
     - circulant size
   * - ``BLOCK_ROWS``
     - 5
     - 2
     - block rows per side (80 checks in the shipped build)
   * - ``DATA_BLOCKS``
     - 10
     - 2
     - data column blocks, numbered from 0
   * - ``MEAS_BLOCKS``
     - 5
     - 1
     - measurement column blocks, numbered after the data blocks
   * - ``LAYER_MAX``
     - 10
     - 4
     - circulants in one block row
   * - ``SIDE_CIRC_MAX``
     - 48
     - 8
     - circulants on one side
   * - ``NUM_OBS``
     - 16
     - 4
     - logical observables per side
   * - ``COUPLING``
     - 3
     - 3
     - largest coupling memory (matrices H0 to H3)

Side X is side 0 and side Z is side 1. Variable ``v`` of column block ``c`` is bit
``c * CIRC + t`` of a side's 240 fault bits, where ``t`` is the variable's index inside
the block. Check ``k`` of block row ``b`` is bit ``b * CIRC + k`` of a side's 80 syndrome
bits.

Values and saturation
---------------------

A positive value means no fault. All arithmetic is on two's complement integers, and every
sum saturates symmetrically:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bits
     - Range
   * - check-to-variable and variable-to-check magnitude
     - 4
     - 0 to 15
   * - check-to-variable message ``c2v``
     - 5
     - -15 to 15
   * - prior and channel term ``L``
     - 6
     - -31 to 31
   * - posterior ``P`` and variable-to-check message ``v2c``
     - 7
     - -63 to 63

``sat6(x)`` clamps ``x`` to -31..31 and ``sat7(x)`` clamps it to -63..63. A table value
(class prior or soft prior) of -32 is taken as written, so software should keep the tables
within -31 to 31. The hard decision
of a variable is a fault where ``P < 0``. ``P = 0`` is no fault.

The code tables
---------------

Each side has one table of circulants, organized by block row. Row ``b`` holds up to
``LAYER_MAX`` entries in issue order ``j = 0, 1, ...``. An entry has a coupling index
``k`` (0 to 3, selecting H0 to H3), a column block ``c`` and a shift ``s``. Check
``t`` of the row is connected to variable ``(t + s) mod CIRC`` of column block ``c`` in
the round that is ``k`` rounds older than the check's round.

A bank with at least one valid entry of coupling 3 is a memory-3 bank. A bank without
one is a memory-2 bank and decodes exactly as in release 1.0. Both kinds follow the rules
on this page, because the rules hold for any ``k`` up to 3.

The observable matrix holds, per side, ``NUM_OBS`` rows of 160 bits over the data
variables. Priors are given per class. Each column block has a 2-bit class, shared by both
sides, and each side has four 6-bit class values. The strength table has 16 signed 4-bit
entries indexed by window position, and the normalization factor ``norm`` is a 4-bit
unsigned number of eighths (8 means 1.0, 6 means 0.75). Each side also has a soft prior
table of eight 6-bit signed values, indexed by a measurement's reliability bin. The
register map in :doc:`interface` shows how software loads these tables.

Row order
~~~~~~~~~

The result never depends on the order of a row, because the hardware forms each check
message as the pass in entry order below would, whatever order the entries arrive in, and
every entry of a row writes a different word. The throughput depends on it only a little.
The processors choose their own write-back order, the words that the next layer reads
first and then by coupling index and column block, and they issue the entries whose words
are ready first, in entry order. The reference codes order every row by ascending
``(k, c)``, and :doc:`microarchitecture` (Schedule as built) gives the slot times measured
with that order and with shuffled rows.

Window, slots and phases
------------------------

A window position counts rounds back from the newest. Position 0 holds the newest round
and position 11 the oldest. A slot is the time between two shifts. At a shift every round
moves one position older, the round at position 11 leaves, and a new round, an abort
marker or an empty round enters position 0.

Every round keeps one physical slot for its whole life. The n-th entry since reset
(counting rounds, markers and empty rounds from 0) takes physical slot ``n mod 12``. The
physical slot selects the round's banks in the store, and no data moves at a shift.

Each position carries the flags of its round: valid, first, final and abort marker. Empty
rounds and abort markers are never valid. A round stays valid until it leaves, unless an
abort clears it.

One slot runs in this order:

#. the shift,
#. phase A of processors 0, 1, 2 and 3,
#. the folds of the post-processor's correction of the round that left at the shift, if
   any (Post-processor below),
#. phase B of processors 0, 1, 2 and 3,
#. the commit of the round at position 11, if it is valid, with its post-processing.

In phase A the even processors work on side X and the odd processors on side Z. In phase B
they swap. Processor ``i`` owns the check rounds at positions ``3i``, ``3i+1`` and
``3i+2``. A check round at position ``p`` sees the variable rounds at positions ``p`` to
``p + 3``, so processor ``i`` touches positions ``3i`` to ``3i + 5``. Two processors on one
side in one phase are six positions apart, so within a phase the processors touch disjoint
state, and their order inside the phase does not change the result.

The hardware overlaps the commit with the next slot. With a memory-3 bank it captures both
sides of the retiring round only after the phase B drains of processors 2 and 3, and the
folds can land after the next shift. The result is still that of the order above: the
round commits after phase B of its last slot, and its folds are in place before any layer
of the next slot takes a syndrome bit.

Layers
~~~~~~

A layer is one block row of one check round on one side. In a phase, processor ``i``
walks the block rows in ascending order. Within each block row it takes its three check
rounds in the phase's offset order, where the offset is the position minus ``3i``:

.. list-table::
   :header-rows: 1

   * - Build
     - Phase A offsets
     - Phase B offsets
   * - shipped
     - 1, 0, 2
     - 2, 1, 0
   * - reduced
     - 1, 0
     - 1, 0

So a phase of processor ``i`` is the sequence of layers
``(b = 0, offsets...), (b = 1, offsets...)`` up to the last block row, 15 layers in the
shipped build.

Live edges
~~~~~~~~~~

An entry ``(k, c, s)`` of a layer whose check round is at position ``q`` is live when all
of these hold:

* ``q + k <= 11``, so the variable round is still in the window;
* the rounds at positions ``q`` and ``q + k`` are both valid;
* no round at positions ``q`` to ``q + k - 1`` has the first flag;
* the round at ``q + k`` is not a final round while ``c`` is a measurement block.

Edges that are not live are skipped. A layer with no live entry is skipped whole and
leaves its stored messages unchanged. The first-flag rule truncates the coupling at the
start of every experiment, and because experiments never share a round it also keeps
back-to-back experiments apart.

Column block states
~~~~~~~~~~~~~~~~~~~

Each column block of each side and physical slot has a state:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - FRESH
     - the round has entered and no layer has read the block yet
   * - STALE
     - the block was read in an earlier slot, so the memory term is due
   * - CURRENT
     - the block has been read in this slot

At a shift every block of the new round's slot becomes FRESH, every CURRENT block of the
other slots becomes STALE, and FRESH and STALE blocks keep their state. The first read of a
block in a slot makes it CURRENT. A block that no layer reads stays FRESH, even over
several shifts, and is committed as no fault.

Each block row of each side and slot also has a FRESH check-row flag. The flag is set at
the shift for the new slot and cleared when the row's message is first written.

The first read
~~~~~~~~~~~~~~

When a layer reads a block, each of its 16 variables is prepared as follows before the
layer uses ``P``.

* FRESH: ``P = L = prior``, where ``prior`` is the class value of the block for the side.
  In a measurement block of a soft round the prior is taken variable by variable instead,
  as ``soft_prior[side][bin]`` with the bin of that variable (Soft rounds below).
* STALE: the memory term is refreshed with ``g = strength[q + k]``, the entry for the
  variable round's position::

      Ls    = sat6(P)
      L_new = sat6(prior + ((g * (Ls - prior)) >>> 3))
      P     = sat7(P - L + L_new)
      L     = L_new

  The product is exact and ``>>> 3`` is an arithmetic shift, which rounds towards minus
  infinity.

  A measurement block of a soft round takes no refresh. ``P`` and ``L`` stay as stored.
* CURRENT: ``P`` and ``L`` as stored.

The block is CURRENT from then on, and its ``L`` is stored at once.

Soft rounds
~~~~~~~~~~~

Each round carries the soft flag of its first beat, and each valid window position carries
it beside the other flags. In a soft round that is not final, variable ``t`` of
measurement column block ``c`` on side ``s`` has the bin ``bin[s][(c - 10) * 16 + t]``
(``(c - 2) * 4 + t`` in the reduced build) of the round's own bin payload, and its prior is
``soft_prior[s][bin]`` from the active bank. That prior is used at the block's FRESH read,
and because the block never refreshes, ``L`` keeps it for the round's whole life. Data
blocks of a soft round use the class prior and the memory term as in a hard round. A
final round has no measurement faults, so the bins of a soft final round are ignored. The
experiment's active bank is the only bank a round can be decoded with, so a soft round
always uses the soft prior table that was active when it entered.

A FRESH block is always first read by a layer of the check round at position 0, because the
first live edge to any block comes from the newest check round that reaches it, and only
the variable rounds at positions 0 to 3 can be FRESH when that happens. A measurement block
whose only entries are in H3 is first read when its round is at position 3.

The layer update
~~~~~~~~~~~~~~~~

For each live entry ``j`` of the layer, in issue order, and each check ``t`` of the row,
the variable ``(t + s) mod CIRC`` of the entry's column block is read. The old message is
zero when the row is FRESH. Otherwise it is rebuilt from the row's stored message for
check ``t``:

::

    mag     = (j == index) ? min2 : min1
    sign    = parity ^ signs[j]
    c2v_old = sign ? -mag : mag
    v2c     = sat7(P - c2v_old)

The check node sees ``m = min(|v2c|, 15)`` and ``n = (v2c < 0)``. It starts each check at
``min1 = min2 = 15``, ``index = 0``, all signs 0 and sign parity 0, and for each live
entry in issue order it does::

    if m < min1:   min2 = min1; min1 = m; index = j
    elif m < min2: min2 = m
    signs[j] = n;  par = par ^ n

Entries that are not live leave ``signs[j] = 0``. After the last live entry the minima are
normalized and the parity takes the check's syndrome bit ``syn`` as it stands at that time
(after every fold into the round, see below)::

    min1   = min(15, (min1 * norm) >> 3)
    min2   = min(15, (min2 * norm) >> 3)
    parity = par ^ syn

The message ``{min1, min2, index, signs, parity}`` is stored for the check, and the row is
no longer FRESH. A check with one live edge keeps ``min2 = 15`` before scaling.

Write-back then visits every live entry once. For each entry it rebuilds ``c2v_new`` from
the new message exactly as ``c2v_old`` above and writes ``P = sat7(v2c + c2v_new)`` back to
the variable. ``L`` does not change at write-back. The entries of a row write different
words, so the order of the write-backs does not change the result.

Because ``c2v_old`` comes from the stored parity, it is reproduced exactly even after a
later fold changes the syndrome.

Commit
------

After phase B, the round ``r`` at position 11 commits if it is valid. Its faults are, per
side, ``e[v] = (P[v] < 0)`` for every variable of a block that is not FRESH, and 0 for the
variables of FRESH blocks. The measurement faults of a final round are therefore 0, because
its measurement blocks are never read.

The residual syndrome of a side is the round's current syndrome with ``H0 e(r)`` added::

    for every entry (b, j) with k = 0 and every check t:
        residual[b*CIRC + t] ^= e[c*CIRC + (t + s) mod CIRC]

The round's faults are then folded into the three younger rounds that still see them.
Each entry with coupling ``k`` (1 to 3) is folded into the round at position ``11 - k``
(10, 9 and 8), with the same indexing as the residual, and the positions are those before
the next shift. A fold into the round at position ``p`` is made only if that round is valid
and no round at positions ``p`` to 10 has the first flag, which is the live-edge rule
without the window limit. An edge from check position ``q`` to a variable round past
position 11 (``q + k`` of 12 to 14) is never live, so from the fold on the syndrome alone
carries its effect.

The observable flips of a side are ``flips[o] = XOR over v < 160 of obs[o][v] & e[v]``.
The frame of a side is the XOR of the flips of every committed round of the experiment so
far. It restarts at each round with the first flag.

Post-processor
--------------

When a committed side leaves unsatisfied detectors, the post-processor looks for a set of
the round's own variables that explains them and commits it with the round. Only the
round's own variables can help, because every older round has already committed. It runs
only when the active bank sets the enable bit of ``POST_CFG``. A bank with the bit clear
decodes exactly as described above, bit for bit and with the same timing.

Levels
~~~~~~

Each variable of the committed round has a level from 0 to 3, which is the number of the
bank's three thresholds that ``|P|`` reaches (``post_level`` in ``cq_pkg``). ``P`` is the
posterior whose sign gave the variable's fault. A variable of a FRESH block has level 0.
The thresholds are 6-bit unsigned fields of ``POST_CFG`` and change only with the bank.
Tests and accuracy runs use the values below, which you load as ``POST_CFG = 0x1008_0401``.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits of ``POST_CFG``
     - Value in tests
   * - enable
     - 0
     - 1
   * - threshold 1
     - 13:8
     - 4
   * - threshold 2
     - 21:16
     - 8
   * - threshold 3
     - 29:24
     - 16

Rule
~~~~

The rule is applied to each side after the residual and the folds of the commit. If the
residual ``r`` is zero, nothing more happens. Otherwise the side is post-processed:

#. The candidates are the round's variables with an H0 entry on a check where ``r`` is
   set. The measurement variables of a final round are never candidates.
#. The candidates are ordered by level, lowest first, and then by variable index
   (``c * CIRC + lane``, so data variables come before measurement variables).
#. At most the first 32 candidates (``POST_CANDIDATES``) are examined, in that order. The
   H0 column of a candidate is the set of checks that its H0 entries reach. Each column is
   reduced over GF(2) against a basis of the columns taken so far. A column that stays
   nonzero joins the basis, and a column that reduces to zero is skipped.
#. The side is solved as soon as ``r`` lies in the span of the basis. The correction ``d``
   is then the set of basis candidates whose columns add up to ``r``. Because the basis
   columns are independent, that set is unique, and any elimination order gives the same
   ``d``. If the candidates run out, or the 32nd has been examined, before that happens,
   the side is unsolved.

A solved side commits ``e ^ d`` with a zero residual, and its observable flips, frame and
fault records come from ``e ^ d``. An unsolved side commits ``e`` and keeps its residual.
The three invariants hold with ``d`` counted among the committed faults.

.. list-table::
   :header-rows: 1

   * - Output
     - Solved side
     - Unsolved side
   * - header bit 11 (X) or 12 (Z) of the round and fault records, post-processed
     - 1
     - 1
   * - header bit 13 (X) or 14 (Z) of the round and fault records, unsolved
     - 0
     - 1
   * - counter 11 (``0x0AC``), post-processed sides
     - counts the side
     - counts the side
   * - counter 12 (``0x0B0``), unsolved sides
     - does not count it
     - counts the side

End and error records carry 0 in bits 11 to 14. A side with a zero residual sets no flag
and is not counted.

Where the correction takes effect
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The H0 part of ``d`` only clears the residual. Its H1 to H3 parts fold into the younger
rounds like the commit's folds, but later: after the next shift, between phase A and phase
B of the slot that this shift starts. The target of coupling ``k`` is then at position
``12 - k``, and the fold is made only if that round is valid and no round at positions
``12 - k`` to 11 has the first flag. Phase A of that slot therefore sees the syndromes
without ``d`` and phase B sees them with ``d``.

A round that committed before an abort keeps its correction, and a round that the abort
marker clears at the next shift takes no fold. A soft clear or a reset drops a correction
whose folds are still owed. A swap happens only once the window is empty, when no fold is
owed.

Ingest
------

The stream carries raw syndromes. The ingest turns them into detection events by XOR with
the previous round of the same experiment, and with zero for the first round. It numbers
the experiments with a 16-bit counter. The first experiment after reset is number 0.

A round is checked as it arrives:

* A round with the first flag opens a new experiment. If an experiment is still open (no
  final round and no abort yet), that experiment is first aborted with cause EARLY_FIRST.
* A round without the first flag in an open experiment must carry the previous sequence
  number plus 1, modulo 2^16. Otherwise the experiment is aborted with cause GAP and the
  round is dropped. The sequence number is checked on the first beat, so a gap in a round
  that is also short or long is reported as a gap only (a long round still has its extra
  beats dropped).
* A round without the first flag while no experiment is open is dropped and counted as a
  dropped round.
* The length of a round follows its own soft flag, read from the first beat: 3 beats for
  a hard round, 13 for a soft round (4 in the reduced build). ``tlast`` before the last
  beat of that length makes a short round (cause SHORT). A last beat without ``tlast``
  makes a long round (cause LONG), and beats are then dropped up to and including the
  next beat with ``tlast``. Either aborts the experiment that the round
  belongs to. The flags are read from the first beat. A short or long round with the
  first flag still takes a new experiment number, aborts any open experiment with cause
  EARLY_FIRST as above, and then aborts its own new experiment, which has no round in the
  window. A short or long round without the first flag outside an experiment is dropped
  and counted as a dropped round.
* After an abort, rounds are dropped until a round with the first flag arrives.
* A final round is passed on and closes its experiment.

An abort is carried by a marker that enters the round queue behind the last good round of
the aborted experiment. It holds the experiment number, the sequence number of the last
good round (0 if there is none) and the cause.

Shifts, flush and abort
-----------------------

A round or marker enters as soon as it reaches the head of the round queue and the chain
can shift. Without a flush the chain waits for input and never invents an empty round. A
flush starts when a final round or a marker enters, and ends when any round enters. While
flushing, the chain shifts in an empty round when all of these hold:

* no entry may enter,
* 320 cycles have passed since the last shift,
* some position from 0 to 11 holds a valid round or a marker.

The flush therefore stops at the shift that takes the last valid round or marker out of
position 11, which is the twelfth shift after a final round entered if no other round
follows it. That round has already committed in its slot at position 11, because both of
its phases and its commit run without a further shift. Empty rounds only appear behind the
end of an experiment, never between two rounds of one experiment, and the decoded result
does not depend on arrival timing.

When a marker enters, every round at positions 1 to 11 after the shift that belongs to the
marker's experiment loses its valid flag. The round that leaves at that shift has already
committed. When the marker itself reaches position 11, the commit unit passes it on in
retire order, and the frame unit emits the abort transfer and the error record, so outputs
stay in commit order.

Boundary costs
~~~~~~~~~~~~~~

Experiments follow each other without a gap, and the chain never holds a round back to
separate them. The input can still wait at a boundary in the cases below. A figure in
cycles is an upper bound, and the slot time is the time from a shift to the next shift
decision.

.. list-table::
   :header-rows: 1

   * - Case
     - Idle resource
     - Bound
     - Cause
     - Removing it needs
   * - first round arrives during a flush slot
     - input
     - the rest of that slot, at most one slot time
     - the processors are in the middle of the slot's iteration
     - abandoning the iteration
   * - first round at the nominal rate after a final round
     - input
     - up to one slot time, because the 320-cycle flush timer fires before the next
       480-cycle round arrives
     - flush timer
     - a timer longer than the round period
   * - first round after the flush has stopped (the window is empty)
     - none
     - 0
     -
     -
   * - table swap at a boundary
     - input
     - until the old experiment's last round or marker has left position 11 and the
       commit and frame units are idle, at most 11 flush slots after the final round's own
       slot plus the commit of that round
     - one active bank
     - a bank selection per round
   * - abort
     - chain
     - the marker's wait in the round queue, then one cycle for the experiment comparison
       and one shift
     - the clear happens at a shift
     - none needed
   * - back-to-back experiments with no idle input
     - none
     - 0
     -
     -

Table swaps
-----------

A swap request validates the shadow bank. A valid bank waits as a pending swap, which binds
to the next round with the first flag at the head of the round queue. That round waits
until the window holds no valid round and no marker and the commit and frame units are
idle. The banks then swap and the round enters. Directly after reset the window is empty,
so a swap takes effect at once. Every round of one experiment is therefore decoded with one
table.

Storage
-------

The storage limit of 131,072 bits counts the store's arrays (posterior, channel term and
compressed check messages), the processors' edge buffers, the check-node accumulators, the
prior, strength and normalization tables, the soft prior tables and the scaled tables that
each processor derives from the normalization factor. A pipeline register that only carries
a value from one stage to the next is logic and counts in the cell area that ``make synth``
reports, not here. The post-processor's bases, candidate lists and reduced residuals hold
parity-check columns and variable indices, not messages, posteriors or priors, so they are
listed apart as other storage and counted in the cell area. The shipped build holds:

.. list-table::
   :header-rows: 1

   * - Item
     - Width
     - Count
     - Bits
   * - Posterior ``P``
     - 7
     - 24 x 240
     - 40,320
   * - Channel term ``L``
     - 6
     - 24 x 240
     - 34,560
   * - Compressed check message (min1, min2, index, 10 signs, parity)
     - 23
     - 24 x 80
     - 44,160
   * - Processor edge buffers (``v2c``)
     - 7
     - 4 x 14 x 16
     - 6,272
   * - Check-node accumulators (two layers in flight)
     - 23
     - 4 x 2 x 16
     - 2,944
   * - Prior, strength and normalization tables (two banks)
     -
     -
     - 292
   * - Soft prior tables (two banks)
     - 6
     - 2 x 2 x 8
     - 192
   * - Scaled normalization tables (``scaled_q``, one per processor)
     - 4
     - 4 x 16
     - 256
   * - Post-processor levels of the retiring round, captured with the signs
     - 2
     - 2 x 240
     - 960
   * - Post-processor settings, enable and three thresholds (two banks)
     - 19
     - 2
     - 38
   * - Total
     -
     -
     - 129,994
   * - Pipeline registers of the processors (logic, not counted)
     -
     -
     - 3,176

The pipeline registers in the last row are the r1 posterior and channel term (4 x 16 x 13
= 832 bits) and scaled prior (4 x 10 = 40 bits), the r2 posterior less channel term, new
channel term and old message as sign, both minima and their choice (4 x 16 x 24 = 1,536
bits), the r3 magnitude and sign (4 x 16 x 5 = 320 bits), and the ``v2c`` word that
write-back looks up a cycle ahead (4 x 16 x 7 = 448 bits).

The synthesis summary (``make synth``) counts the arrays of the RAM wrappers, which are the
first four rows (125,312 bits), and the soft prior tables (192 bits). The accumulators,
the scaled tables and the other tables were counted from the RTL.
Syndrome bits (24 x 80, 1,920 bits) are listed separately and do not count. The
reliability bins are input data like the syndrome bits, wherever they are held, and do
not count either: the ingest's assembly register (480 bits), the bin queue beside the
round queue (16 x 480 = 7,680 bits) and the bin buffer, which holds the rounds at
positions 0 to 3 (4 x 480 = 1,920 bits).

Memory-3 reference codes
------------------------

You write the memory-3 reference codes with ``python3 dv/scripts/cq_codes.py --memory3``,
the random ones with ``--random-memory3`` and the two tables without an H0 entry in X row 0
with ``--no-h0-row``. They are two-block codes like the other
reference codes, with ``H_X = [A | B]`` and ``H_Z = [B^T | A^T]``, and the generator stops
unless galois finds ``H_X H_Z^T = 0`` over GF(2) for the static code, which is the sum of
the data parts of H0 to H3.

.. list-table::
   :header-rows: 1

   * - Code
     - Files
     - Content
   * - ``largest_m3``
     - ``.json``, ``.apb``
     - the largest limits (48 circulants a side, rows of 8 data and 2 measurement
       entries) with H2 and H3 on both sides, built from the circuit-level fault model
       below, 2 logical qubits
   * - ``row_h3``
     - ``.json``, ``.apb``
     - every data row holds one H0 entry and seven H3 entries (group algebra of
       Z5 x Z16 with A = y^a0 in H0 and y^a1, x y^a2, x^2 y^a3 in H3, and B of four
       monomials in H3), measurement entries in rows 0 to 3 only, 4 logical qubits
   * - ``h3_meas``
     - ``.json``, ``.apb``
     - the data entries of ``largest_m3``, and in row ``b`` the measurement entries
       ``(3, 10 + b)`` unshifted and ``(3, 10 + (b + 1) mod 5)`` shifted, so that every
       measurement block is first read at position 3
   * - ``reduced_m3``
     - ``.json``, ``.apb``
     - the reduced build's code with the entry (2, 1, 2) of X row 1 and the entry
       (2, 1, 3) of Z row 0 moved to H3
   * - ``random_m3_01`` to ``random_m3_20``
     - ``.apb``
     - random codes at the largest limits from seeds 301 to 320, with couplings 0 to 3 for
       A and B, two couplings of each row's own for its measurement entries, and H2 and
       H3 on both sides
   * - ``largest_m3_no_h0``, ``reduced_m3_no_h0``
     - ``.json``, ``.apb``
     - ``largest_m3`` with every coupling of X row 0 raised by 2, so that its measurement
       entries sit in H2 and H3, and ``reduced_m3`` with X row 0 cut to its two data
       entries, in H1 and H3. Neither change touches the static code, and X row 0 of both
       has no H0 entry

The rows are in ascending ``(k, c)`` order, as in the other reference codes, except at the
phase barriers. The first layer of a phase, in row 0 at check position ``q``, meets the last
layers of the neighbours, in row 4 at positions ``q - 3`` and ``q + 3``. An entry ``(k, c)``
of row 0 therefore reads the same word as an entry ``(k + 3, c)`` or ``(k - 3, c)`` of row
4, and such entries are moved to the end of row 0 so that they are read last. In
``largest_m3`` these are the X entries (0, 5) and (0, 7). The processors choose the
write-back order themselves. Random codes with an odd number shuffle the issue order of
every row.

Circuit-level fault model
-------------------------

``largest_m3`` has the static code of ``largest`` (A = (1 + y^15) I, and B of five
group-algebra monomials over Z5 x Z16 plus three single blocks). Its couplings come from a
model of the syndrome extraction circuit. Each monomial has a gate layer of its own in the
circuit of a side, and a data fault strikes between layers 3 and 4, so a check that meets
the qubit in layers 0 to 3 sees the fault one round late. The ancillas of each block row
are read out some rounds after their round, and this readout latency delays every detector
of the row. The coupling of an entry is the latency of its row, plus one when its gate
layer comes before the fault. A data fault can therefore flip detectors of its own round
and of the round three later (X column blocks 5, 7 and 9, Z column blocks 0, 1, 2 and 4).

.. list-table::
   :header-rows: 1

   * - Monomial
     - Blocks
     - Gate layer
     - Extra delay
   * - A: 1
     - diagonal
     - 4
     - 0
   * - A: y^15
     - diagonal
     - 0
     - 1
   * - B: y^3
     - offset 0
     - 5
     - 0
   * - B: x y^13
     - offset 1
     - 1
     - 1
   * - B: x^2 y^12
     - offset 2
     - 6
     - 0
   * - B: x^3 y^14
     - offset 3
     - 2
     - 1
   * - B: x^4 y^11
     - offset 4
     - 7
     - 0
   * - B: y^2
     - row 4, column 2
     - 8
     - 0
   * - B: y^12
     - row 2, column 0
     - 9
     - 0
   * - B: y^11
     - row 3, column 3
     - 3
     - 1

.. list-table::
   :header-rows: 1

   * - Side
     - Readout latency of block rows 0 to 4, in rounds
   * - X
     - 0, 2, 1, 0, 2
   * - Z
     - 1, 0, 2, 2, 0

The fault classes are the columns of the code, so the sampler (``sample_circuit`` in
``dv/scripts/cq_errors.py``) takes any code, ``h3_meas`` and the random codes included.

.. list-table::
   :header-rows: 1

   * - Fault
     - Probability
     - Detectors flipped
   * - data fault, each data qubit and round
     - p
     - every check of the qubit, after the latency of its row and one round more when
       its gate comes before the fault (the entries of H0 to H3)
   * - measurement fault, each check and hard round
     - p
     - the entries of its measurement variable, in ``largest_m3`` its own check in its
       round and the next (H0 and H1)
   * - measurement fault, each check and soft round
     - the sign error of the soft readout model at p
     - as for a hard round, with the bin taken from the reading

A fault is drawn only when every detector that it flips lies inside the experiment, so a
variable whose entries reach ``k`` rounds ahead takes no fault in the last ``k`` rounds of
an experiment. For a measurement fault in H0 and H1 this is the rule that the final round
has none. Without it a data fault in the last rounds could flip an observable while
flipping few or no detectors, and the failure rate would measure the end of the stream
rather than the decoder.

``python3 dv/scripts/cq_errors.py --memory3`` writes the memory-3 stimulus files at
p = 0.01, and each has its fixed-point expected file ``<name>_fixed.exp`` in
``dv/tests/cases``.

.. list-table::
   :header-rows: 1

   * - File
     - Code
     - Experiments
   * - ``largest_m3_p.stim``
     - ``largest_m3``
     - three of 16 hard rounds, 44 of the 48 committed rounds with faults
   * - ``largest_m3_zero.stim``
     - ``largest_m3``
     - two of 16 rounds at p = 0
   * - ``largest_m3_soft.stim``
     - ``largest_m3``
     - six of 16, 16, 12, 4, 1 and 16 rounds from sequence number 0xFFF4, each round soft
       with probability 0.25 (13 of 65)
   * - ``h3_meas_soft.stim``
     - ``h3_meas``
     - three of 16 rounds, the first two all soft and the third soft with probability 0.5

Memory-3 accuracy
-----------------

``make accuracy`` ends with the memory-3 comparison. It decodes ``largest_m3`` on 2,000
experiments of 16 rounds drawn under the circuit-level fault model with seed 2024, once
with the floating-point model and once with the fixed-point model, which loads the class
priors of the sample's rate (8 at p = 0.005). The target is a fixed-point failure rate at
most 1.25 times the floating-point rate, at a rate where the floating-point model fails
1 % to 10 % of the experiments. You can run it alone with ``cq_accuracy.py
--memory3-only``.

The rate was chosen from the floating-point model alone, before the fixed-point model was
run at it. A scan of 400 experiments (``cq_accuracy.py --scan-memory3``) gave failure rates
of 1.25 % at 0.002 and 0.003, 2.0 % at 0.004, 4.0 % at 0.005, 5.0 % at 0.006 and 5.5 % at
0.008, and 0.005 was taken as the rate nearest the middle of the range on a log scale.

.. list-table::
   :header-rows: 1

   * - Comparison
     - Failed experiments of 2,000
     - Result
   * - fixed-point against floating-point, memory 3, p = 0.005
     - 64 against 55 (3.20 % against 2.75 %)
     - ratio 1.164, met

Every experiment that the floating-point model fails, the fixed-point model fails too. The
two 95 % intervals (2.47 % to 4.07 % and 2.08 % to 3.56 %) overlap widely, so the margin
to the target is within sampling noise. On a shared machine the whole ``make accuracy``
run took 974 s, 228 s of it for the memory-3 comparison, and the three earlier figures
came out exactly as before.

Post-processor test files
-------------------------

You write the codes with the post-processor on with ``python3 dv/scripts/cq_codes.py
--post`` and their streams with ``python3 dv/scripts/cq_errors.py --post``. The codes are
copies of ``largest``, ``largest_m3`` and ``reduced`` whose ``.apb`` files also write
``POST_CFG`` with the test thresholds. Each stream has its fixed-point expected file
``<name>_fixed.exp`` from ``cq_decoder.py``, and the reference model's self-test compares
itself with all three.

The streams use p = 0.03, well above the rate of use case 3, so that many sides are
post-processed. Each seed was picked so that the results change when the corrections fold
before phase A. The two streams on ``largest_post`` also change when the folds land after
phase B, and the memory-3 stream does not.

.. list-table::
   :header-rows: 1

   * - File
     - Code
     - Experiments
     - Sides post-processed, unsolved
   * - ``largest_post_p.stim``
     - ``largest_post``
     - three of 16 hard rounds
     - 45, 0
   * - ``largest_post_mixed.stim``
     - ``largest_post``
     - five of 16, 16, 8, 1 and 12 rounds from sequence number 0xFFF6, each round soft
       with probability 0.5 (24 of 53)
     - 34, 0
   * - ``largest_m3_post_p.stim``
     - ``largest_m3_post``
     - three of 16 hard rounds under the circuit-level fault model
     - 13, 2

Post-processor accuracy
-----------------------

``make accuracy`` decodes the hard sample of use case 3 (``largest``, 2,000 experiments of
16 rounds at p = 0.003, seed 2024) once more with the post-processor on, in both models.
The fixed-point model orders the candidates by level at thresholds 4, 8 and 16, and the
floating-point model by the exact ``|P|``, with ties by index in both. The fixed-point
decoding of the same sample with the post-processor off gives the comparison of on
against off. You can run the hard and post-processor comparisons alone with
``cq_accuracy.py --post-only``.

At p = 0.003 the post-processor leaves so few failures that the ratio of the two models
rests on a handful of experiments. Both models with the post-processor on are therefore
also compared at a rate of their own, p = 0.008, where the fixed-point model loads the
class priors of that rate (7). The rate was chosen from the floating-point model alone,
before the fixed-point model was run at it. A scan of 400 experiments
(``cq_accuracy.py --scan-post``) gave failure rates of 0.50 % at 0.004, 2.0 % at 0.006,
5.0 % at 0.008, 7.0 % at 0.01 and 13.0 % at 0.015. The rates 0.006 and 0.008 lie equally
near the middle of the 1 % to 10 % range on a log scale, and 0.008 was taken because its
larger failure count leaves less sampling noise in the ratio.

.. list-table::
   :header-rows: 1

   * - Comparison
     - Measured
     - Target
     - Result
   * - fixed-point against floating-point, post-processor on, p = 0.003
     - 9 against 7 failed experiments (0.45 % against 0.35 %)
     - ratio at most 1.25
     - ratio 1.286, missed
   * - fixed-point against floating-point, post-processor on, p = 0.008
     - 90 against 82 failed experiments (4.50 % against 4.10 %)
     - ratio at most 1.25
     - ratio 1.098, met
   * - fixed-point failure rate, post-processor on against off, p = 0.003
     - 9 against 67 failed experiments (0.45 % against 3.35 %)
     - lower
     - met
   * - committed rounds left with unsatisfied detectors on either side, fixed point,
       post-processor on against off, p = 0.003
     - 0 against 333 of 32,000 rounds (0 % against 1.04 %)
     - lower
     - met

At p = 0.003 the fixed-point model fails every experiment that the floating-point model
fails, and two more. The two 95 % intervals (0.21 % to 0.85 % and 0.14 % to 0.72 %)
overlap almost entirely, so the miss is within sampling noise, but it is a miss of the
stated limit, and ``make accuracy`` reports it as a failure. At p = 0.008 the two models
share 81 failed experiments. Of the sample at p = 0.003, the fixed-point model fails 60
experiments with the post-processor off that it decodes correctly with it on, and 2 with
it on that it decodes correctly with it off. Every side that the post-processor
examined in this sample was solved within its 32 candidates.

The whole ``make accuracy`` run took 785 s on a shared machine, and the hard, soft,
soft-against-hard and memory-3 figures came out exactly as before the post-processor was
added.
