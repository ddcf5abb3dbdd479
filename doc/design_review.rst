=============
Design review
=============

The slice architecture was reviewed before design work by reviewers who had no part in it and
worked from the requirements and the plan only. Each finding is a failing case worked through the
plan. A second reading of the plan against the requirements added the cases marked R, the
protocol models the cases marked P, and the timing runs the case marked T. The fix of every
finding is in the specification (the slice interface document). It is in the RTL too, except
where the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A full-line write hit commits, and its bank write waits behind a read-modify-write. Its
       entry and credit are returned at commit, the next write takes the freed data slot, and the
       bank writes the new request's data into the old line.
     - data corruption
     - A write keeps its data slot and credit until the data has been taken into the bank or the
       write-back buffer.
     - test ``corner_credit_cycling``
   * - DR-2
     - A write hit sets a way dirty. A miss to the same set issued two cycles later reads the old
       row, sees the way clean, evicts it without a write-back and writes the stale row back. Two
       misses two cycles apart pick the same way.
     - data corruption
     - The decision stage merges every row committed since the operation's read, with the held
       ways and allocations of those commits.
     - test ``corner_same_set_pairs``, tests ``cex_window`` and ``cex_window_depth``, tag
       pipeline unit test (distance cases)
   * - DR-3
     - A miss with a dirty victim is returned at P4 after the operation ahead took the last
       write-back entry, while a same-set hit behind it has already used its row with the new tag.
     - lost write-back
     - Trackers, write-back entries and bank slots are reserved in P3 counting the operation in
       P4. Only replacement state can be lost by a return.
     - tests ``corner_last_resource`` and ``cex_reserve_counts_p4``, tag pipeline unit test
       (reservation cases)
   * - DR-4
     - A read is forwarded from a full-line write-back entry, the response is held off, B frees the
       entry and a new victim overwrites the line store before the forward is read.
     - data corruption
     - An entry counts its pending forwards and is freed only after B with the count at zero.
     - test ``corner_read_wb_buffer``, tracker unit test
   * - DR-5
     - With fewer fill buffers than read IDs, first beats of interleaved bursts take every buffer
       and the second beats can never be accepted.
     - deadlock
     - One fill buffer per read ID, taken by the first beat.
     - test ``corner_fill_interleave``
   * - DR-6
     - A partial write merges into a line with a double-bit error in another word. The merge
       re-encodes the word with good check bits.
     - silent data corruption
     - The merge writes such a word with its check bits XORed with a fixed pattern of even weight
       (R6).
     - test ``corner_ecc_poison``, data unit test
   * - DR-7
     - One-port tag banks with a row write four stages after the read give 0.8 lookups per cycle
       for random and sequential sets and 0.5 for stride 4.
     - missed requirement
     - Row write buffers per bank, unchanged rows not written, XOR-folded bank select and an
       arbiter that prefers free banks.
     - tag pipeline unit test (``lookups_random``, ``lookups_sequential``, ``lookups_stride4``)
   * - DR-8
     - Victim choice in one stage estimates at 2.35 ns against 2,083 ps.
     - timing failure
     - Per-way keys in P2, forwarding patches keys, one 16-way pick in P3.
     - ``make synth``
   * - DR-9
     - The 256-set slice keeps about 24,000 bits of flop state, past the 40,000-cell limit for a
       whole-block layout.
     - layout failure
     - ``make pnr`` runs the 256-set slice whole if its cell count allows, otherwise unit by unit.
     - Cell count of the 256-set slice, synthesized with its unit boundaries kept (the flow's
       synthesis step with ``AWL_SETS=256`` and ``SYNTH_HIERARCHICAL=1``, which
       ``make netlist-check`` now runs): 542,478 cells on the RTL before the line buffers moved
       into RAM, so ``make pnr`` lays it out unit by unit. ``make netlist-check`` gave 349,983
       cells on the RTL of the seventh full-size ``make synth`` and 349,602 on the RTL of this
       release. Synthesized alone at 256 sets (``make pnr-synth-<module>``), only ``awl_data`` is
       over 60,000 cells, and it is laid out by its sub-modules (DR-10). The layouts of
       ``awl_cfg``, ``awl_axi``, ``awl_data_rsp``, ``awl_data_store`` and ``awl_data_fill`` pass
       (``make pnr-<module>``), and the others have not finished
   * - DR-10
     - At 256 sets, synthesized alone, ``awl_data`` is 238,142 cells, ``awl_ingress`` 89,031,
       ``awl_mshr`` 81,482 and ``awl_tagpipe`` 79,177. Each is past the 60,000 cells that one
       layout takes on a 24 GB machine, because arrays of more than 4,096 bits (fill buffers,
       line store, write-data buffers, tracker reader lists, tag row write buffers) sit in flops
       behind wide muxes.
     - layout failure
     - The line buffers go into ``awl_ram_2p``, one RAM per beat so that no write mask follows
       the beat (``ALWAYS_MACROS`` keeps the halves in macros). The tracker reader lists and a
       copy of line, set and way go into payload RAMs. The tag row write buffers hold one row
       each, and forwarding-window entries keep the state bits and the one changed tag.
       ``awl_data`` is laid out by its four sub-modules.
     - ``make pnr-synth-<module>``: ``awl_data`` 128,190 (``awl_data_bank`` 24,505,
       ``awl_data_fill`` 12,708, ``awl_data_store`` 9,633, ``awl_data_rsp`` 3,776),
       ``awl_ingress`` 53,904, ``awl_mshr`` 46,455, ``awl_tagpipe`` 53,168. The ``awl_data`` and
       ``awl_data_bank`` counts are from the RTL before the line buffers were split by beat. The
       design review of the RAM change is under "Line buffers in RAM" below
   * - R1
     - A partial write sleeps for a write-back entry while a younger full-line write of the same
       class to the same line commits. The older partial data then lands over the newer line.
     - data corruption
     - A request is not issued while an older request of its class to the same line is
       uncommitted.
     - tests ``review_part_full_wb_full`` and ``cex_class_order``
   * - R2
     - After a reset of the slice alone, the memory still returns a read burst for an old tracker,
       and it fills a new miss with the same read ID.
     - data corruption
     - The slice reset is the AXI interface reset, so the memory side is reset with it, and
       requesters clear their credits. This is stated as a rule of the interface.
     - test ``reset_mid_traffic``
   * - R3
     - Reads keep hitting a full-line write-back entry, so its forward count never reaches zero
       and a write to the line sleeps forever.
     - livelock
     - After its B an entry takes no new forwards. A later read is returned with line busy and
       replays once the entry is freed.
     - tests ``review_poll_wb_line`` and ``cex_late_forward``
   * - R4
     - A request returned for want of a tracker or write-back entry loses every freed one to
       younger operations already in the pipeline.
     - starvation
     - Every request returned for want of a tracker or entry holds its own reservation of that
       pool until it commits, and free members are kept for the holders in age order.
     - test ``cex_reserve`` and the message model (counterexample ``cex_reserve`` of
       ``make -C model counterexamples``, which writes ``model/build/cex_reserve.fail``)
   * - R5
     - A maintenance clean reports completion while its last write-backs wait for AXI W, so a
       device reads stale memory.
     - stale data
     - Completion waits until every write-back entry occupied at the walk's last commit has had
       its B.
     - test ``review_maint_clean_done``
   * - R6
     - A fixed poison check pattern leaves about 28% of poisoned words decoding as good or
       correctable, depending on their data.
     - silent data corruption
     - Poisoned words keep the check bits of their data XORed with a constant whose syndrome is
       always an even-weight double error.
     - primitive unit test (SECDED poison), test ``corner_ecc_poison``
   * - P1
     - A write sleeps on the tracker of a no-allocate read. At every close a younger read of the
       line opens a new tracker first, so the write never commits.
     - starvation
     - A request is not issued while an older request waits for its line.
     - tests ``cex_line_order`` and ``p1_line_sleeper``
   * - P2
     - A write sleeps because every way of its set is held. At every close a younger read miss to
       the set takes the freed way.
     - starvation
     - A request that may allocate is not issued while an older request waits for a way of its
       set.
     - tests ``cex_set_order`` and ``p2_set_sleeper``
   * - P3
     - A write holds the write-back reservation while it sleeps on its line. A read returned for
       want of an entry then loses every freed entry to younger partial writes until the write's
       line is filled from memory.
     - starvation, bounded by the memory latency
     - Every request returned for a pool holds its own reservation until it commits. Free members
       are kept for the holders in age order, a request without a reservation needs more free
       members than there are holders, and the return that gives a reservation replays at once.
     - test ``cex_single_reservation``, the tag pipeline unit testbench, and the message model,
       which checks the rule as built and shows the case with one reservation per pool
       (counterexample ``cex_single_reservation`` of ``make -C model counterexamples``)
   * - T1
     - ``RREADY`` computed from ``RID`` in the same cycle fails setup by 9 ps between the input and
       output delays of the memory port.
     - timing
     - First a registered accept bit per read ID, selected by ``RID``. That kept a combinational
       path from an AXI input to an AXI output, which AXI4 does not allow, so ``RREADY`` now comes
       from the flops of a two-beat R input stage (section "Registered RREADY and reset gates").
     - tests ``axi_comb_paths``, ``corner_fill_interleave``, ``corner_r_stage``, assertions in
       ``awl_axi``, ``make synth``

Line buffers in RAM
===================

The plan that moves the fill buffers, the write-back line store and the WB and ST write-data
buffers from flops into ``awl_ram_2p`` was reviewed in the same way, from the requirements, the
architecture, the slice interface (section "RAM wrappers") and the plan itself (data bank notes,
section "Line buffers in RAM", and ingress unit note, section "Write data in RAM"). The RTL was not
read. The fixes of LB1 and LB4 were built with the fill buffers, the bank grant and load cycle and
the slot read port, and the line store part of the plan was built after them in
``awl_data_store``, with the fixes of LB2 and LB3.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LB1
     - Buffer 5 is picked in ``t``, so copy R is read in ``t`` and its line is on the output in
       ``t+1``. The response channel is held off from ``t+1`` to ``t+3``, and copy R is not read
       again while the reader waits. The plan relies on the wrapper holding its output until the
       next read, but the macro it tiles onto (``fakeregfile_32x46``) drives ``rdata_out`` to X
       after every cycle with ``ren_in`` low in its platform model, and its timing view promises no
       hold. On the macro the reader takes an undefined line in ``t+4`` with status OK.
     - data corruption
     - The synthesis copy of ``awl_ram_2p`` provides the hold itself, by an output register loaded
       in the cycle after each read or by keeping the last read address enabled. Copy R is the only
       user that needs its output for more than one cycle, and its held row is never written while
       the reader waits because its buffer is busy, so a repeated read is safe there.
     - The synthesis copy of ``awl_ram_2p`` keeps the last read in an output register and shows it
       until the next read. Data unit testbench, test "fill hold", in configuration
       ``small_macro`` (synthesis copy of the wrapper on macro models that return random data
       after a cycle without a read), and configuration ``wdata_macro`` for the slot buffers.
       Both fail when the hold is removed from a copy of the wrapper. The netlist top-level test
       with response backpressure has not been run.
   * - LB2
     - A victim read of bank 2 lands in the line store in cycle ``L``. The plan says that a slot
       copy "keeps out of the cycle after each landing". Built as written, a copy granted in
       ``L-1`` writes the line store in ``L`` together with the landing, and one of the two lines
       is lost. The ``o_store_next`` rule in the next sentence keeps the grant out of ``L-1``,
       which is correct.
     - lost write-back (text only)
     - Say that a copy is never granted in the cycle before a landing, so that its write never
       falls in a landing cycle.
     - Data unit testbench, test "line store meetings", which fails unless a copy is queued in the
       cycle before a landing and checks every copied line on W and on forwards.
       ``p_one_store_write`` is on in every test
   * - LB3
     - The plan says that only bank writes from an idle bank get slower. A read hit queued behind a
       full write in an idle bank now issues in ``t+3`` instead of ``t+2``, because the write takes
       a grant and a load cycle. A forward can no longer be taken as soon as its entry is present.
       It is valid one cycle after the present bit with W idle and two cycles after with W
       reading. Bounds that add up these latencies, such as the stated response bound of the
       progress proof, were set from the old figures.
     - wrong latency figure
     - State the added latency of reads behind a buffer write and of forwards, and recheck the
       bound of the progress property and the testbench time-outs against it.
     - A forward is valid one cycle after its present bit with W idle and two with W reading
       (data bank notes, section "Line store"). Data unit testbench, test "forwards under W" (one
       forward line every two cycles while W reads in every cycle). Tests
       ``corner_read_wb_buffer``, ``review_poll_wb_line`` and ``cex_late_forward`` with the
       checker's response bound. ``make formal`` had not been run again, and its progress bound of
       20 cycles was already exceeded by a read miss, which is slower than a forward. The
       response bound of ``make formal`` is now 22 cycles for a lone request (24 for the first
       of two reads that meet in one set), and ``make formal`` has passed with it (Formal proofs)
   * - LB4
     - The plan turns ``o_slot_rd_*`` into a request with data one cycle later and moves
       ``o_slot_release`` to the data cycle, but the slice interface, section "Data banks", still
       says the slot is read combinationally. The specification decides where RTL and tests
       disagree, so a data unit testbench written from it drives slot data in the request cycle
       and fails the new RTL.
     - specification gap
     - Update the slice interface, section "Data banks", with ``o_slot_rd_valid``, the one-cycle
       slot data, the release timing and the forward fetch, in the same change as the RTL.
     - Data unit testbench, every test, with the slot line driven one cycle after the read and
       random data in every other cycle, and a check that each release names the slot read in the
       cycle before

We also checked these points and found no fault:

- Rates. Every R beat is written into both fill copies through their one write port. Copy R needs
  one pick per two cycles at the response port's 0.5 lines per cycle, and copy B needs 0.40 bank
  writes per cycle for streaming misses. Each line store array gives one read per cycle, so W at
  one beat per cycle and forwards at one line per two cycles fill both arrays and no more. The slot
  port stays at one read per cycle, and busy banks keep their two-cycle spacing, including a
  partial write granted from the gap. Read hits never touch the buffers.
- Macros. ``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64`` of the ASAP7
  platform have one read and one write port with a per-bit write mask in their timing views, and
  the counts of 64 and 44 macros are right. Their platform Verilog models are not usable for
  netlist simulation, because ``fakeregfile_64x64`` and ``fakeregfile_128x64`` are modelled as
  one-port and ``fakeregfile_32x46`` ORs write data into the row and ignores the mask.
  ``syn/config.mk`` lists only fakeram macros and filters out only fakeram models, so it must gain
  the chosen macro and its model. The counts were wrong. As built they are 66 and 46, because
  each 288-bit line store array takes 7 ``fakeregfile_32x46`` or 5 ``fakeregfile_64x64`` (data
  bank notes, section "Organisation"). ``syn/config.mk`` now lists the three fakeregfile macros
  in ``AWL_MACROS`` and leaves the project's own macro models under ``syn/ram`` out of the
  synthesis sources.
- Same-cycle meetings. A fill buffer is read only after both beats and its fill command, a line
  store entry only after its present bit or AW, and a write-data slot only after both beats and its
  commit. A row is rewritten only after its buffer, entry or slot is freed, and the forward count
  keeps an entry from being freed between a fetch and its take. We found no case of a read and a
  write of one row in one cycle.
- A slot copy writes the line store in ``t+1``. The plan should say that ``o_wb_ready`` and the
  present bit follow that write and not the grant in ``t``, so that AW and W never read the entry
  in the cycle it is written.
- The text allows a fill command to be accepted in the cycle of beat 1. The pick and the copy B
  grant must then come at least one cycle after the accept, as the timing table shows. Both are
  gated by the registered command flag, and the data unit testbench test "fill beat 1" counts
  commands accepted with their beat 1.
- Reset. Every read of the four buffers is gated by reset state (busy, present and full-line flags,
  pick and load registers), and no port accepts a transfer until the tag walk ends, so no RAM row is
  read before it is written after a reset. Later, to meet timing, a full-line write was stored
  with every byte enable set as its beats are written, so the full-line flags no longer gate the
  slot read. A slot is read only after both of its beats are in and its write has committed.
- Errors. RRESP errors, fill readers and poison of the line store stay in flops and gate the RAM
  data. The full-line flags did so too until full-line writes were stored with every byte enable
  set. The write-data channels carry no poison, so there is nothing to
  carry through the write-data RAM.
- With ``WB_CREDITS`` or ``ST_CREDITS`` at 1 the wrapper address would be ``$clog2(1) = 0`` bits
  wide. The parameter table gave no minimum for the credits. A minimum of 2, with an elaboration
  stop in ``awl_ingress_wdata``, was set first. The table now gives 1 to 16 for every class, and
  ``awl_ingress_wdata`` gives a one-slot class a RAM of two rows, whose second row is never
  used, so the address is one bit wide. The formal build runs with ``ST_CREDITS = 1``.
- The fill RAMs keep 16 rows at any ``TRACKERS``, and the two copies double the fill data state in
  a formal build that contains ``awl_data``.

Registered RREADY and reset gates
=================================

Two later changes at the ports were reviewed in the same way, from the requirements and the slice
interface (sections "Memory port", "Reset", "Flow control", "Transactions" and "Internal
interfaces"), without the RTL. R beats now enter a two-beat input stage so that ``RREADY`` comes
from flops, and every ready, valid and credit output is gated with ``i_rst_n`` at the top level so
that it is low from the first cycle of a reset. The specification was changed for RR1, RR2, RR4 and
RR5 before the RTL was merged.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR1
     - Buffer ``i`` holds burst ``k`` while its readers wait on a stalled response channel. Both
       beats of burst ``k+1`` of ID ``i`` are taken into the stage. If the fill were reported
       when the port takes the second beat, the tracker of ``k+1`` would send its fill command and
       be answered from the buffer that still holds ``k``. Likewise a per-ID error bit set when
       the port takes a first beat would be set and cleared in one cycle by two bursts of one ID.
     - data corruption
     - The first or second beat bit, ``RRESP``, the tracker FIFO pop and the fill report follow a
       beat when it leaves the stage, and the stage keeps ``RRESP`` per slot.
     - test ``corner_r_stage``, assertions ``p_r_expected``, ``p_rlast_second_beat`` and
       ``p_rready_strict`` in ``awl_axi``
   * - RR2
     - A write's second data beat is offered in the first cycle of a reset. ``o_cwd_ready`` is
       now low there, and a requester that keeps offering the beat after the reset would have it
       taken as beat 0 of its next write. A response whose beat 0 was taken loses beat 1 the same
       way.
     - specification gap
     - The requesters and the hint receiver are reset with the slice and drop what they had
       partly sent or received (slice interface, section "Reset").
     - test ``reset_partial``, the bus-functional models, which drop partial transfers at a reset
   * - RR3
     - The gates add a path from ``i_rst_n`` to the AXI outputs with 243 ps between the reset's
       1,040 ps and the port's 800 ps. The gates sit at the top level, which no layout contains,
       and ``make synth`` times the reset with an ideal drive.
     - timing
     - The reset's buffer tree is in the netlist, so the SDC gives the reset input the 600 ps of
       the mesh inputs instead of 1,040 ps, which counted the tree twice. The gates are not in any
       unit layout (README, known issues).
     - ``make synth`` (+156 ps, where the same RTL failed by 284 ps with the reset at 1,040 ps)
   * - RR4
     - The memory port section said that no AXI output depends on an AXI input while the reset
       now gates the valids, and that a second beat can always leave while its own first beat may
       still wait.
     - unclear specification
     - ``i_rst_n`` is named as the exception, and a second beat leaves once its first has left.
     - none needed
   * - RR5
     - An APB read set up just before a reset now waits through it, and the register map did not
       say which value it returns.
     - unclear specification
     - It completes as an access set up in the first cycle after the reset and returns the value
       after the reset (register map, first section).
     - test ``reset_partial``

We also worked these cases and found no fault: sixteen IDs interleaved with every first beat ahead
of the second beats, a first beat waiting with another ID's second beat behind it, both slots
holding first beats of busy IDs, back-to-back bursts of one ID, an ``RRESP`` error on a first beat,
a fill buffer held by a stalled response channel, a reset in mid-burst with beats in the stage,
and ARVALID or WVALID high with the memory stalled when the reset comes. A full stage always
drains, because a fill buffer is freed by its fill command, which follows both beats of its own
burst and never waits for another R beat. With nothing waiting, a beat passes through the stage
with the latency it had before, so one beat per cycle still reaches the fill buffers.

Read ID rotation
================

The change that gives read IDs in rotation instead of ``ARID = t mod 16`` was reviewed in the same
way, from the requirements, the slice interface (sections "Parameters", "Core response and
completion", "Credits", "Ordering", "Memory port", "Reset", "Trackers, write-back entries and
memory" and "Data banks"), the memory port notes and the data bank notes (section "Fill buffers").
The RTL and the testbench were not read, and nothing was run for this review. ``awl_axi`` gives
each AR the next ID, keeps a FIFO of tracker numbers per ID and holds an AR while the FIFO of the
next ID is full. The fill report carries the read ID, and the tracker names that fill buffer in its
fill command.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RI1
     - The memory port notes, section "Read channel", still give ``ARID = t mod 16``, an
       ``o_ar_ready`` that depends on the ID of the request, and FIFOs that keep only the tracker
       bits above the ID and can never fill. At full size, tracker 5 sends the first AR after a
       reset and gets ``ARID`` 0. A FIFO that keeps only ``5 >> 4 = 0`` gives back tracker 0 at
       the fill, and the readers of tracker 0 get the line of tracker 5. With a memory that
       withholds ID 0, the reads sent as ARs 0, 16, 32 and 48 fill the FIFO of ID 0 while the
       other IDs free their trackers, and AR 64 finds it full, which the notes say cannot
       happen.
     - data corruption if built from the notes
     - Section rewritten for the rotation: the ID counter, whole tracker numbers in the FIFO,
       ``o_ar_ready`` from the FIFO of the next ID, and the full FIFO as a wait that happens. The
       RTL keeps whole tracker numbers.
     - ``axi_id_rotation`` (memory withholding one ID until its FIFO is full), the reference
       model's data check in ``random_traffic``, which reorders IDs
   * - RI2
     - At 8 trackers (the small tests) section "Memory port" says that the rotation wraps from 15
       to 0 and that bursts of one ID are 16 ARs apart, and then that a build with fewer than 16
       trackers rotates over ``TRACKERS`` IDs. A port checker written from the first sentence
       expects ``ARID`` 8 on the ninth AR after a reset, where the later sentence gives 0. The
       FIFO depth is also given twice, as ``ceil(TRACKERS / 16)`` and as
       ``ceil(TRACKERS / min(TRACKERS, 16))``.
     - unclear specification
     - Section "Memory port" now states once that AR ``k`` after a reset has
       ``ARID = k mod N`` with ``N = min(TRACKERS, 16)``, the limit of ``ceil(TRACKERS / N)``
       reads per ID and that bursts of one ID are ``N`` ARs apart.
     - the reference model checks every ``ARID`` against the AR count since reset and the reads
       outstanding per ID, in every top-level test at the small and full sizes;
       ``axi_id_rotation``
   * - RI3
     - A memory that answers one ID late slows every read. At full size, with ID 5 answered after
       1,000 cycles and every other ID after 100, one AR in 16 has ID 5 and the stream stops
       while four of them are outstanding. At most 64 ARs then leave in 1,000 cycles, or 0.064
       lines per cycle on AXI R. With ``ARID = t mod 16`` the same memory ties up only the four
       trackers of ID 5, and the other 60 still cover the 100-cycle latency.
     - performance, outside the stated targets
     - None, because the targets are measured at a fixed latency. An AR that skipped a full ID
       would take an ID that depends on the cycle in which a beat leaves the R input stage, which
       no port shows. Section "Memory port" now says that one slow ID holds back every later AR,
       and the README lists it under known issues.
     - ``perf_stream_slices`` and ``perf_stream_miss`` cover the target at a fixed latency, and
       ``axi_id_rotation`` checks that the AR stream waits at a withheld ID. Nothing measures the
       throughput with a slow ID

We also worked these cases and found no fault:

- A withheld ID stops AR but cannot deadlock. A full FIFO holds only reads already sent, and AXI
  lets no R burst wait for a later AR. A full R input stage drains as before, because both held
  first beats wait for fill buffers that are freed by fill commands, which wait for neither AR nor
  R. A tracker with ``trk_wait_wb`` asks for no AR until its write-back entry is freed, so it takes
  no ID and no FIFO slot, and no B waits for a read.
- FIFO depth at any ``TRACKERS`` from 4 to 64. Across all IDs the FIFOs hold
  ``min(TRACKERS, 16) x ceil(TRACKERS / 16)`` reads, which is never less than ``TRACKERS`` (48 at
  40 trackers, 32 at 20). With a memory that answers in AR order, the read that last used the next
  ID was sent that many ARs earlier. If it were still outstanding, every later read would be too,
  and no tracker would be free for the new AR. The FIFO check therefore never holds an AR with
  such a memory, and full trackers behave as they did with ``ARID = t mod 16``.
- Fill buffer reuse. A burst is reported only after its first beat has entered the buffer of its
  ID, and that beat enters only after the fill command of the burst before it has freed the
  buffer. No two trackers hold one buffer ID at once, so ``buf_id`` always names the line of its
  own tracker.
- An ``RRESP`` error on a first beat, between two bursts of one ID. The error stays with the beat
  in the stage and with its ID until the second beat leaves, as in RR1. The rotation does not
  change it.
- A reset in mid-burst. The ID counter, the FIFOs, the stage and the stored read IDs of the
  trackers are control state and are reset. The memory is reset with the slice (R2), so the first
  AR after the reset has ``ARID`` 0 and no old burst can arrive for it.
- The budget at a fixed 100-cycle latency. On a ready response channel with an empty bank queue,
  a fill buffer is free again about ten cycles after the handshake of its first beat. Its fill
  report comes with the second beat, and the fill command, the reader pick, two response beats and
  the bank grant follow, with the two cycles of the accept bit at the end. The next burst of the
  same ID follows 15 other bursts at no more than one beat per cycle, so it arrives at least 32
  cycles after the first. That leaves about 22 cycles for the bank queue, the response channel and
  the round-robin pick of fill commands. With one reader per line, each fill takes two response
  cycles and two bank cycles, no more than its burst takes on R, so no backlog forms.
- Port checks. The ``ARID`` sequence depends only on the AR count since reset. Counting a read as
  outstanding until its ``RLAST`` handshake, a checker can require at most
  ``ceil(TRACKERS / 16)`` reads of each ID, because the slice frees the FIFO slot later than that.

These points are not faults, but the specification should state them:

- The 0.40 lines per cycle hold for one reader per line on a ready response channel. A stream at a
  stride of four lines over dirty victims places the victim read and the fill write of every miss
  in one bank, four bank cycles per line, and reaches at most 0.25 lines per cycle whatever the
  IDs. Two merged readers per line need four response cycles per line and give the same limit.
- "AR can follow the handshake of that beat by a few cycles" gives no bound. A stated number of
  cycles from the ``RLAST`` handshake to the earliest AR of that ID would let a checker show that
  no AR is held for longer than needed.
- At 4 and 8 trackers a miss can now wait for the read sent 4 or 8 ARs before it, which never
  happened with ``ARID = t mod 16`` because each tracker had an ID of its own. Response bounds and
  time-outs set at those sizes should be checked again, and ``make formal`` has not been run on
  the change.
- The formal, small and full builds use 4, 8 and 64 trackers, so the ID counter always wraps at
  a power of two. A build at 12 trackers, run with the small tests, would check the wrap from 11
  to 0.
