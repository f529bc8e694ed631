Known issues
============

The block has no known data corruption or hang. The issues below are
features not yet built, targets that are missed or met with little margin, checks that are limited or
waived, rules that are argued rather than proven, and code left as it is. Each has one line
and its reason.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The post-processor (``cq_post``) is built and runs in every test, but its sign-off is
       not complete.
     - The shipped build's routed netlist is not proven whole (below), and the engine's own
       proof at the formal build's size and the proofs of ordering and isolation with the
       enable on are not done. Each miss is listed below.
   * - Merged windows for two code blocks and two chains in parallel are not built.
     - They are later work, after the post-processor.

Targets missed or met without margin
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The release tests draw a different random stimulus than the testbench without the
       post-processor, so their figures differ slightly from that tree's (for example
       5,728 against 5,725 cycles of 20,000-round latency, and 3,738 against 3,729 and 3,704
       against 3,688 cycles in ``top_ring_flush_latency`` and ``top_m3_flush_latency``).
     - With the post-processor off the RTL runs cycle for cycle as the tree without it. The
       testbench without the post-processor gives the same figures on both
       (``top_ring_flush_latency_slow_bus``, ``top_ring_flush_latency``,
       ``top_continuous``), and in the two flush tests the end record reaches the result DMA
       3,664 and 3,630 cycles after the final round enters in both trees. Only the arrival
       times and the bus's random answers move. The post-processor's watch process is started
       inside an existing process to keep the main stream, but other draws of its testbench
       code still shift it.
   * - The post-processor and its capture path take 11.8 % of the block's cell area, over
       the 8 % target (15,864.6 of 133,946.4 µm² in ``make synth`` when the post-processor
       was added, against 118,081.8 µm² for the tree without it). The share was not measured
       again on the present RTL, whose cell area is 134,132.0 µm².
     - Each side's elimination basis holds 32 vectors of 80 check bits and 32 combination
       bits, about 4,000 flops with their XOR updates, and the reduced echelon form that the
       one-step reduce needs lets every vector combine any examined candidate, so the
       combinations cannot be made triangular. Sharing one engine between the sides misses
       the 64-cycle added latency.
   * - ``make synth`` meets the clock by 51.3 ps with an ideal clock, and its estimate of the
       layout meets it with no time to spare.
     - Synthesis trades the paths' time for area differently as the design changes, so the
       worst paths move by tens to hundreds of picoseconds between runs on small edits
       elsewhere. The worst paths now are the result DMA's record address adder and the
       post-processor's basis reduction.
   * - With the post-processor on, the fixed-point against floating-point ratio at the rate
       of use case 3 (p = 0.003) is 1.286, over 1.25 (9 against 7 failures in 2,000).
     - With so few failures the two 95 % intervals overlap almost entirely. At p = 0.008,
       where the floating-point model fails 4.1 %, the ratio is 1.098. With it on, the
       fixed-point failure rate falls from 3.35 % to 0.45 % and the rounds left with
       unsatisfied detectors from 333 to 0 of 32,000 (``make accuracy``).
   * - The end record of a final round with idle input misses the 3,840-cycle budget of use
       case 2 when the bus takes more than 171 cycles from its burst address to its write
       response, or more than 107 cycles with the post-processor active on the final round.
     - Its burst address is issued 3,668 to 3,669 cycles after the final round enters with
       the post-processor off, and up to 64 cycles later with it active (Interface document,
       Write bursts). With answers delayed up to 150 cycles and the post-processor off,
       ``top_ring_flush_latency_slow_bus`` meets it by 4 cycles. No test runs the slow bus
       with the post-processor active, so the second allowance is derived, not measured.
   * - With the memory term off, the largest reference code misses the accuracy limit
       (ratio 1.43, from ``python3 dv/scripts/cq_accuracy.py --code
       dv/tests/cases/largest_nomem.json``).
     - Its weight-2 columns meet a single check in the final round, and a check message is
       limited to 11 after normalization, so the variable cannot flip without the memory
       term. The code set has no construction at the largest limits with every column of
       weight 3 or more.
   * - The soft fixed-point against floating-point ratio (1.224) meets its limit of 1.25 by
       a small margin.
     - The 95 % intervals of the two failure rates overlap widely.
   * - The memory-3 accuracy ratio (1.164 at p = 0.005) meets 1.25 only within sampling
       noise.
     - The circuit-level fault model is simplified: one fault point a round, no hook or
       ancilla faults, independent sides and one probability for every class.
   * - Hold slack at the fast corner is thin: 1.9 ps in the shipped layout and under 10 ps
       in the reduced build and the processor.
     - Most of the 184,781 hold buffers of the shipped layout sit between registers, not at
       the ports, and the 50 ps clock uncertainty applies to hold as well as setup. The
       reduced build's clock tree step inserted 14,608 hold buffers for 11,638 endpoints and
       stopped at its buffer limit, and the repair after global routing added 519.
   * - A table at the slot-time bound leaves no margin to 320 cycles.
     - ``top_slot_accepted`` measures exactly 320 cycles, and the shuffled random code of
       ``top_random_19`` measures 319.
   * - ``random_m3_07`` measures exactly its bound of 312 cycles with a backlog.
     - ``top_m3_review_slot_random_07`` shows that the bound has no margin on that table.
   * - The register-file macro of the bin queue is timed at the typical corner while the
       cells are timed at the slow corner.
     - The macro has a Liberty at the typical corner only. Its simulation model
       (``dv/models/``) is written from the macro's pin list, not taken from the kit.

Checks limited or waived
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The layout check finds no lost delay on a constant output.
     - Such an output has neither an arrival nor a timing check in the router's timer. The
       shipped build has 29 (``m_axi_awaddr[4:0]``, ``m_axi_awburst``, ``m_axi_awcache``,
       ``m_axi_awid``, ``m_axi_awprot``, ``m_axi_awsize`` and ``m_axi_wstrb``), the reduced
       build the same and ``m_axi_wdata[63:52]`` and ``m_axi_wdata[15]``, 42 in all, and the
       processor none. A deliberate test bug on a copy of the constraints showed it
       (``tools/README.rst``).
   * - The layout check finds no delay counted from the wrong register on an input that
       drives nothing.
     - Such an input (38 in the reduced build, 401 in the processor and 7 in the shipped
       build) is tested through its arrival alone, so a register with the same clock arrival
       passes. A deliberate test bug showed it.
   * - The layout check does not compare the port delays with the budgets of the Interface
       document (Port timing).
     - It prints the delays that it reads (50 ps and 625 ps on every timed port of both
       layouts) but tests only that they exist, agree across edges and corners, and count
       from the reference register.
   * - The shipped build's top module is proven only through the hook that reconnects unit
       inputs before the netlist is written.
     - The router leaves unit inputs that nothing inside their unit reads on nets without a
       driver when it buffers the net or takes out a buffer or an inverter pair of
       synthesis, and names none of them, so the proof depends on the hook's own record. On
       the shipped layout of the present RTL the flow's hook left 2 of 498 such inputs
       without a driver, because their drivers stood behind an inverter pair that the record
       did not yet follow. The present hook, run again by hand on that database with a
       record written from its netlist step, reconnected all 498 in 650 s, and no layout
       has yet run it within the flow.
   * - A kept unit can gain ports in the router's timing repair, and is then proved only
       together with its parent.
     - The repair after the clock tree of the shipped layout of the present RTL rebuffered
       two bank selects across the ports of ``u_store.g_side[0].g_slot[5].u_bank`` and gave
       the bank 4 ports that its RTL lacks, with a warning, although the hook keeps the
       ports of kept units. The layout with the settings of ``syn/config.mk`` did the same to
       another bank. The router's database offers no way to take a port out again,
       so the unit-by-unit proof takes such a unit within its parent's proof, against its
       own RTL module (``tools/README.rst``). The proof of ``cq_store`` with that bank took
       93 s. The layout with the settings of ``syn/config.mk`` also gave ``u_regs`` two clock
       ports of the tree, and ``u_regs`` was then proved within ``cq_top``, whose control
       rule is off.
   * - The shipped layout of the present RTL and settings is proven equal to its RTL in 36 of
       its 38 modules. Two processors fail at bit 8 of ``proc_store_cmsg_req``.
     - That bit is read outside the processor only by store inputs that nothing in the store
       reads. In that layout the router left it inverted at the port of ``g_proc[0]`` and
       undriven at the port of ``g_proc[3]``, while the logic inside ``g_proc[0]`` was proved
       equal on a copy with the port corrected. The shipped build has 49 such output bits. The
       first layout of the present RTL, at 40 % core utilization without a setup margin,
       proved 38 of 38 modules with the present hooks but missed setup at WC by 49.2 ps. No
       layout has yet run with both the present settings and a mend for these outputs
       (``tools/README.rst``).
   * - The equivalence proof of the reduced build runs with the control rule off.
     - The register of the reset synchronizer finds no partner in the reference, so glitches
       on the clock and the clears are left to timing (``tools/README.rst``).
   * - The gate-level test runs on the synthesized netlist of the reduced build, not on a
       routed one.
     - That is the netlist that ``make gate`` takes, and no gate-level run of a routed
       netlist is made.
   * - Mutants M26 and M27 (store padding entries past the window) are waived.
     - Their reasons are given in ``dv/mutants/mutants.tsv``. They are the two waivers
       allowed, so no further waiver is left.
   * - Some RTL is not reached by any test.
     - ``dv/coverage/notes.rst`` lists that code and the stimulus that would reach it.
   * - The mutant runner can read every mutant of a test as not run.
     - It recognizes a started test by the first line of its baseline log, and a simulator
       warning that names a file path on that line hides it, as a testbench declaration
       order once did.
   * - The table check does not refuse a check row with more than 8 data or 2 measurement
       entries.
     - Legal release tables have such rows.

Argued but not proven
---------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - With the post-processor enabled in a bank, the chain proofs hold only to 40 cycles
       from reset (task ``post_path``), and the safety and flush tasks assume it off.
     - Closing the induction with the enable free needs invariants for correction rows in
       the walk's stages and for the job and correction flags, which are not written. The
       chain and commit checkers assert ordering, isolation, the correction-owed bound and
       the fold timing in every test.
   * - The engine's solved and unsolved rules (a solved side's correction explains its
       residual, an unsolved residual lies outside the span of the examined columns) are
       asserted in simulation (``cq_post_checker``, the engine's unit test) but not proven.
     - A proof harness was written for an earlier form of the engine and reads internal
       names that the pick rewrite removed. It is not in the tree.
   * - The post-processor's term of the slot-time bound (``F`` = ``POST_RELEASE_SHIFT_CYCLES``)
       is argued from the commit unit's cycle sequence, not proven.
     - The tables of ``top_post_short_phase_b`` and ``top_post_reduced_short_phase_b`` are
       decided by the term and measure well under it (43 of 105 and 28 of 59 cycles).
   * - Three steps of the slot-time bound's derivation (Interface document, Slot-time
       bound) are argued: a stall delays later reads by at most its own length, a phase
       start waits on no neighbour's write-back, and slots at experiment boundaries are not
       bounded apart.
     - The bound equals the measured slot counter on every table run, but no proof covers
       these steps.
   * - The memory-3 terms of the slot-time bound (barrier wait, fold hold and capture hold)
       are argued upper bounds.
     - They are conservative (``largest_m3`` is bounded at 309 and measures 306), equal
       ``dv/scripts/cq_slot_tables.py`` and the reference model on every stored table, and
       stayed at or above the measured slot time on every memory-3 table run. The tables of
       ``cq_slot_tables.py`` depend on ``PROC_DRAIN_LIMIT`` and the commit walk's latency,
       and must be written again when either changes.
   * - The processor proofs check where write-backs land only to 20 cycles.
     - That depth reaches the first round's first write-backs but no reused slot. The
       capture and fold rules of the boundary checker run in simulation only (Formal proofs
       document).
   * - The chain proofs cut the processors and the store, and exclude a reset after the
       first cycle.
     - The soft clear's bound of 101 cycles on the reduced build rests on processor
       latencies of 39 cycles to ``issued`` and 8 to ``drained`` (``PROC_ISSUE_LIMIT`` and
       ``PROC_DRAIN_LIMIT``), which the processor checker asserts in every test and the
       proofs assume.
   * - After a clear the proofs let the experiment number jump by up to 31.
     - The limit is argued from the ingest, not proven.
   * - The rule that every FRESH read of a soft round's measurement block comes from
       processor 0's layer at position 0 is asserted in every top-level test
       (``cq_boundary_props_checker``) but not proven.
     - The proofs show by induction that such a read finds the bin buffer entry of its own
       round (``a_soft_bins_own``, tasks ``reads`` and ``scoreboard``, and bounded at 20
       cycles in task ``writes``). They cut the ingest, so they show which entry a read
       finds, not the bin values.
   * - With coupling memory 3, the argument that the kept FRESH mask outlives both captures
       of the retired round (Microarchitecture document, Message and posterior store)
       assumes a valid newest descriptor.
     - With an aborted or empty round at position 11 nothing holds the next shift, and only
       the length of the empty slot keeps the captures first. The shortest such slot seen
       was 34 cycles, and the latest late capture came 13 cycles after its shift.
   * - The shipped build's two capture rules are checked in simulation only.
     - On the reduced build both kinds of table capture after all phase B drains, so the
       proofs do not tell the two rules apart. The reference model has no timing, so a
       capture that misses a late write-back shows only where that write-back changes a
       sign, and the commit and boundary checkers assert the capture rule in every test.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The reference model and the NumPy models take the post-processor's rule from the same
       text, and the NumPy models know only the shipped sizes.
     - A misreading common to both would not show against each other. The directed cases
       of the model's self-test were derived by hand, and the reduced build's
       post-processor is checked against the reference model alone.
   * - The testbench measures the added latency from a walk end that it infers from the
       documented timing.
     - No walk-done signal is visible at the ports. The commit checker's
       ``a_post_added_latency`` asserts the limit on the real walk end in every test.
   * - ``top_post_m3_clear_sweep`` places its clears 30 to 60 cycles after a shift, while a
       correction's folds may land up to 86 cycles after it.
     - The sweep was not extended to the end of the correction walk.
   * - A FRESH block is not expected to hold a candidate at a capture, which is argued, not
       shown.
     - The store checker asserts that a FRESH block captures level 0 (mutant M89).
   * - Removing the hold of a retired bank until its capture changes no decoded output.
     - The new round's write-back still lands after the capture. Without the X bank's hold
       (mutant M45 of release 1.0, whose line coupling memory 3 rewrote), 17 tests failed
       through the commit and boundary checkers only. The Z bank's hold (M64) is caught by
       the checkers only, because only processor 0 reads the new round's Z bank, in phase
       B, at least three cycles after the Z capture, so the hold never refuses a read.
   * - No mutant row covers the hold of the retired X bank since M45 left the table, and
       its margin is thin.
     - On a copy without it, three memory-3 tests changed no output. Reads of the new
       round's X bank were accepted up to 3 cycles before the X capture, and their first
       write-back landed 4 cycles after it on the reduced build (11 on the shipped build).
   * - The commit checker and the sequencer checker each hold their own copy of the formula
       for the processors whose drains a capture waits for.
     - Each derives it from the window shape (``WINDOW``, ``COUPLING`` and ``SPAN``),
       independent of the sequencer's ``CAPTURE_PROC_FIRST``. On a copy with that constant
       set to ``NUM_PROC - 1``, ``a_capture_after_writers`` fails ``top_m3_row_h3``,
       ``top_m3_backlog`` and ``top_m3_reduced_backlog``.
   * - The issue barrier at the oldest position shows in decoded outputs only with a few
       codes.
     - It shows where the last live X layer of a final round at position 11 has fewer
       entries than the layer before (``random_m3_20``, ``random_14``). On a copy without
       the barrier's term (mutant M71), ``top_m3_review_oldest_markers``,
       ``top_review_oldest_markers`` and ``top_m3_review_oldest_flush`` differ from the
       model. On ``largest_m3`` and ``reduced_m3`` the late write lands in the shift's own
       cycle, and only the boundary property and store checkers fail
       (``top_m3_review_oldest_flush_largest``, ``top_m3_reduced_review_oldest_markers``,
       ``top_m3_aborts``, ``top_m3_reduced_aborts``). No memory-2 test on ``largest`` or on
       the reduced build reached the hazard on that copy.
   * - The soft clear is tested against an untaken commit result only where that result is
       an abort marker retired right behind a final round.
     - Only that marker waits (40 cycles on the shipped build, 16 on the reduced build)
       while the frame unit forms the round's flips, and no test leaves a round's result
       untaken. ``top_review_clear_offered``, ``top_m3_review_clear_offered`` and
       ``top_reduced_review_clear_offered`` clear 4 to 12 cycles into that wait. A held
       feed-forward port alone never leaves a result waiting, because the output credits
       stop the chain first.
   * - The clears against owed bursts were not run on a planted fault.
     - ``top_review_clear_owed``, ``top_m3_review_clear_owed`` and
       ``top_reduced_review_clear_owed`` clear while the host memory holds a burst's data
       beats, its answers or both, and every clear met a burst still owing them.
   * - ``top_clear_swap`` and the held-round swap tests set the reference model from the
       design.
     - The model has no timing and cannot tell whether a soft clear met a swap before or
       after it took effect, so ``top_clear_swap`` reads the outcome from the registers and
       the held-round swap tests hold the model's round queue until the request.
   * - The port-level mode of the testbench checks less than the full mode.
     - It does not check the commit results, the residual invariant, the bursts that stop
       short of a round's end or the tail in every cycle. Tests that need a shift count, the
       end of a soft clear or an error response refuse to run in it (Verification
       document).
   * - The stimulus-file tests, the saturation and enable tests and the comparison with the
       NumPy model run on the shipped build only.
     - The NumPy models know only the shipped sizes, so the reduced build's soft rounds are
       checked against the reference model alone. The reduced tests apply the shipped
       build's latency limit.
   * - ``sw/cq_regs.h`` describes only the shipped build's soft round layout.
     - The header is written for the shipped build.
   * - A write response with no burst in flight is ignored, ``bid`` is not checked, and
       EXOKAY counts as an error.
     - The result DMA follows the Interface document (Write bursts), which ignores ``bid``
       and takes only an OKAY response as success.

Behaviour and code left as is
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - A memory-2 swap can take effect a few cycles later than in release 1.0.
     - A swap now also waits until every started phase has drained, so that a change of
       the capture rule never meets a phase in flight. No slot time or decoded bit changes.
   * - The synthesis summary asks for the soft prior tables only in the whole block.
     - Since soft readout it asked for them in every design, which stopped the processor's
       layout at synthesis.
   * - The ingest keeps a copy of the round queue's read pointer for the bin array
       (``round_queue_read_copy_q``).
     - The copy keeps the register file macros' address pins off the head select into the
       sequencer, which otherwise missed the clock by 81.9 ps in ``make synth``. The ingest
       checker asserts it equal to the pointer.
   * - Repeated code is left where a scan of the tree for repeated lines found it needed.
     - The port lists of the top, the units and their checkers are connected by name, as
       the house style requires. The reset and the soft-clear or start branches of
       ``cq_commit.sv`` and ``cq_cfg_tables.sv`` that set the same registers are apart
       because the reset is asynchronous. Also left are the pipeline stage declarations of
       the slot-time bound, the RAM wrappers (one per macro kind), the reset-seen enable of
       nine bound checkers, and the unit testbench and model self-test cases, each with its
       own stimulus. The early clear sweep of the review tests stays apart from the
       memory-3 cut sweep, because it plans each clear from the shift before its target.
   * - The scan for repeated code covered only its largest pairs.
     - It listed the 200 largest pairs of the tree and of ``rtl/``, and the rest were not
       looked at one by one. It reads no ``.svh`` file, so the testbench classes were
       scanned on a copy with their files renamed. The random code draws, the code-file
       fields and register addresses of the scripts, the accuracy checks, the fault-count
       check, the model's table window decode, the testbench's CTRL word, the table
       assumptions of the two block proof harnesses and the review tests' copies of the
       ring and memory-3 steps were each merged into one piece.
   * - The drain queue of ``cq_window_proc.sv``, the descriptor queue of ``cq_commit.sv`` and
       the record buffer and burst queue of ``cq_result_dma.sv`` keep their own pointers.
     - The drain queue is a two-register shift queue with no pointers. The descriptor queue
       keeps two drain pointers beside its head, reads its newest entry at the tail less
       one and clears every pointer to 0. A result DMA pointer moves by a whole burst, a
       discard rewinds one, and the burst queue has three pointers. The processor walk's
       layer queue and the read stages' finish queue run on ``cq_fifo_ctrl``.
   * - Two bound checkers each build the entering window position, and two each define
       ``bank_index()``.
     - Each checker stands alone.

Failing tests
-------------

Tests that fail for a known reason are listed in ``dv/known_issues.list``, one a line with
the reason, and ``make test`` reports them apart without failing. Each listed test is also
given here. No test is listed at present.
