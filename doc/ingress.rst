=======================
awl_ingress unit note
=======================

The ingress unit holds every request from its acceptance until the tag pipeline has finished with
it, and issues at most one operation per cycle into P0. It is built from these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``awl_ingress``
     - run enable, write data buffers and slot reads, pick result, issue rule checks
   * - ``awl_ingress_accept``
     - port decode, misroute check, entry allocation and the same-line predecessor at accept
   * - ``awl_ingress_entries``
     - every header entry, the age matrix, the commit and release decode, line and set holds
   * - ``awl_ingress_entry``
     - one header entry: its operation, its state from accept to free, and its eligibility
   * - ``awl_ingress_order``
     - line and set match between request entries, and the hold behind older returned entries
   * - ``awl_ingress_pick``
     - class priority, weighted round robin and the order within a class
   * - ``awl_ingress_issue``
     - issue register, shadow of the operations in P1 to P4, data bank room
   * - ``awl_ingress_resv``
     - reserved counts of the tracker and write-back pools, and the rank of the operation in P3
   * - ``awl_ingress_answer``
     - error response and completion registers, misroute log
   * - ``awl_ingress_credit``
     - credits owed and returned per class
   * - ``awl_ingress_wdata``
     - line data buffer of one write class, filled in request order
   * - ``awl_ingress_pkg``
     - the lowest set bit and the index of a one-hot bit of an entry vector, used by
       ``awl_ingress_accept`` and ``awl_ingress_answer``

Entries
=======

Each class has its own header entries, numbered by ``op.slot`` within the class.

.. list-table::
   :header-rows: 1

   * - Class
     - Source
     - Entries
     - Line data
     - Freed
   * - RD
     - core reads and the reserved core opcode
     - ``RD_CREDITS``
     - none
     - at commit, or when ``awl_data`` takes the ERR response (``i_err_rsp_ready``), which can be
       before the response is taken at the port
   * - WB
     - core full-line and partial writes
     - ``WB_CREDITS``
     - one line per entry
     - when the completion is taken and ``i_slot_release`` has arrived
   * - ST
     - stash port
     - ``ST_CREDITS``
     - one line per entry
     - as WB
   * - MT
     - maintenance operations (``i_mt_*``)
     - ``MT_DEPTH``
     - none
     - at commit
   * - IN
     - internal operations (``i_in_*``)
     - ``IN_DEPTH``
     - none
     - at commit

An entry moves through these states:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - FREE
     - unused
   * - DATA
     - a write waiting for its two data beats
   * - READY
     - may be picked when eligible
   * - PICK
     - in the issue register for one cycle
   * - PIPE
     - issued, in P0 to P4
   * - SLEEP
     - returned, waiting for its wake event
   * - FIN
     - committed write or refused request, waiting for its answer, its slot release or its misroute
       log entry

A credit is owed back whenever an RD, WB or ST entry goes to FREE. The owed count of each class
starts at the class size after reset, and one credit per class leaves per cycle once
``i_init_done`` has been seen. An entry is counted in the first cycle that it reads FREE, as the
difference between the free vector and its registered copy, and its credit leaves at the earliest
in the second cycle after that. The count is not taken from the next state of the entry, because that state
depends on port inputs of the same cycle (the opcode at accept, the answer readies, the slot
release), and their decode, the population count and the add did not fit into one cycle. An
entry is accepted only from FREE and stays busy for at least one cycle, so every free is seen
once. The request ports are ready from the cycle after ``i_init_done`` rises, which is never later
than the first credit.

The line data of each write class is held in RAM (section "Write data in RAM"). Each write class
keeps a queue of the slots that still wait for data, in request order. ``o_cwd_ready`` (``o_swd_ready``) is high while that queue
is not empty, or when a write is accepted in the same cycle, whose beat 0 then goes straight to its
new slot. Byte enables of a full-line write read back as all ones.

Issue
=====

The issue path is two stages. In the pick stage the arbiter chooses one entry from registered
entry state, and the chosen operation is registered. In the next cycle it drives ``o_issue_valid``
and ``o_issue_op``. An entry is eligible when all of these hold:

- it is READY, which for a write means both beats have arrived;
- no operation to its line is in the issue register or in P1 to P3, so that none will be in P1 to
  P4 when it issues. Each entry compares its line with the issue register once per cycle and
  shifts the result for three cycles, and a new entry takes the same three bits from a comparison
  at accept;
- no older entry of its class to the same line is uncommitted. Each entry records the youngest
  such entry at accept and waits for that one to commit, because same-class entries to one line
  commit in acceptance order;
- no older entry of its line waits after a return with ``RET_LINE_BUSY`` (line order, below);
- if it may allocate, no older entry of its set waits after a return with ``RET_SET_FULL`` (set
  order, below);
- its tag bank is not in ``i_tag_bank_stall``;
- its data bank has ``i_bank_q_free`` at least two more than twice the number of operations to
  that bank in the issue register and P1 to P4.

Maintenance operations are exempt from the line rules, because their line field holds a set, and
they never block other entries. A bank stall can rise between the pick and the issue, so the
issue register checks ``i_tag_bank_stall`` again. When the bank is stalled it drops
``o_issue_valid`` and the entry goes back to READY.

The arbiter chooses in this order:

#. Class IN, whenever it has an eligible entry.
#. The oldest urgent entry of any other class (see Starvation bound).
#. The class chosen by weighted round robin among RD, WB, ST and MT. The current class keeps the
   grant while it has an eligible entry and has had fewer consecutive grants than its weight
   (``ARB_WEIGHT``, 0 counts as 1). Otherwise the next class in the order RD, WB, ST, MT with an
   eligible entry takes over.

Within a class, woken entries go ahead of entries that have never issued. Within that tier,
entries whose tag bank is not in ``i_tag_bank_busy`` go first, and then the oldest entry wins. Age
is kept as an order matrix over all entries, set at accept, so the same matrix orders the class
picks, the urgent pick and the reservations.

With no stalls the unit issues one operation per cycle whenever some entry is eligible.

Line and set order
------------------

An RD, WB or ST entry waits from a return with ``RET_LINE_BUSY`` or ``RET_SET_FULL`` until it
issues again, whether it is still asleep or already woken. Each entry keeps this as two flags,
line wait and set wait. A return sets the flag of its reason and clears the other, and both are
cleared when the entry issues. They are not cleared at the pick, because a stalled issue sends the
entry back to READY without replaying it.

- Line order: an entry is held while an older entry of the same line has its line wait set. This
  applies to RD, WB and ST entries, whatever their classes.
- Set order: an entry that may allocate is held while an older entry of the same set has its set
  wait set.

The unit cannot tell at issue whether an entry will hit, so the set rule holds every entry that
may allocate: a read, a full-line core write, and a full-line stash with ``op.stash`` set. A partial
write never allocates, and a stash taken while the stash mode is off updates a hit and writes
around a miss, so neither is held. A read or write that would have hit is delayed until the older
entry has replayed.

A search for an older waiter of the same line at pick time would put a 42-bit compare per pair of
entries in front of the arbiter. Instead ``awl_ingress_order`` keeps two symmetric match matrices
over the RD, WB and ST entries, one for the line and one for the set index. A pair bit is written
when either entry is accepted, from the compare of the incoming line with the stored line of the
other entry, or of the two incoming lines when the core and stash ports accept in the same cycle.
Lines do not change between accept and free, so the bit holds until the next accept of either
entry. Entry ``i`` is held when

.. code-block:: text

   held[i] = |(older[i] & same_line[i] & line_wait)
           | may_alloc[i] & |(older[i] & same_set[i] & set_wait)

Every term is a register, so the hold adds an AND and one OR over the request entries ahead of the
pick. The two matrices take 992 flops at the default credits (32 entries), and the accept compares
each port line with all 32 stored lines.

The hold is taken from the flags as they stand in the pick cycle. An older entry that is returned
by the commit of that same cycle is marked one cycle later, too late for the pick. The issue
register therefore checks the hold of its entry again, as it does the bank stall, and a held
operation drops ``o_issue_valid`` and goes back to READY. This costs one issue slot, and only when
a return and a pick of its line or set fall in the same cycle.

Maintenance and internal entries are neither held nor waiters. A maintenance operation carries a
set rather than a line, and it is returned for a held way. An internal operation invalidates the
way of a failed fill, and that tracker closes only when the operation commits. Requests of the
line can be asleep waiting for that close, so holding the internal operation behind them would
deadlock.

Retry
=====

A returned operation puts its entry to sleep with the return reason.

.. list-table::
   :header-rows: 1

   * - Reason
     - Wakes on
   * - ``RET_SET_FULL``, ``RET_TRK_FULL``
     - ``i_evt_trk_close``
   * - ``RET_WB_FULL``
     - ``i_evt_wb_free``
   * - ``RET_LINE_BUSY``
     - either event
   * - ``RET_BANK_FULL``, ``RET_REPLAY``, any other value
     - at once

Events are recorded from the cycle of issue until the return, and an event in the return cycle
counts too, so an entry whose event came while its operation was in the pipeline wakes at once.
Every sleeper of a reason wakes on one event, and those that again find no resource sleep again.

Reservations
------------

Each entry keeps a tracker and a write-back reservation bit. A return with ``RET_TRK_FULL``
(``RET_WB_FULL``) sets the bit, and the commit of the entry clears it, so an entry in FREE never
holds one. ``awl_ingress_resv`` keeps the number of holders of each pool in a register that
counts up on a return that sets a bit and down on a commit that clears one. It drives the two
counts on ``o_resv_trk_count`` and ``o_resv_wb_count``.

With each issue it sends ``o_issue_resv``, the two bits of the issued entry. The rank of an
operation, the number of holders older than it in the age matrix, is counted in its P2 cycle from
the entry number that ``awl_ingress_issue`` keeps for each of P1 to P4, and sent registered on
``o_p3_rank`` in its P3 cycle. The operations then in P3 and P4 are left out of the count, because
their takes reach the tag pipeline by other ways, and the commit of the P2 cycle adds one late bit
after the population count. The tag pipeline notes (section "Reservation") give the rule. An
assertion checks the registered rank against a count over the holders of the P3 cycle.

Two wake rules come with the reservations:

- a return that sets a bit puts the entry back to READY at once, like ``RET_REPLAY``. The pool
  may have had free members that were all kept for holders, and then no event need follow;
- a commit that clears a bit without taking a member of that pool (``trk_alloc`` or ``wb_alloc``
  low) counts as an event of that pool for every sleeper, because a younger holder may have been
  refused for that reservation alone.

``RESV_CNT_W`` is seven bits, enough for every entry of all five classes at the largest credits.

Answers and errors
==================

Error responses (RD) and completions (WB and ST) each have an output register that holds one
answer until it is taken, and the lowest-numbered entry that owes an answer is loaded next. A
committed write owes a completion when ``commit.complete`` is set, with ``commit.status``. It owes
a slot release when its commit has ``bank_wr_full``, ``bank_wr_part`` or ``store_from_slot``.

A request is refused when its opcode is illegal for its port, or when ``i_misroute_en`` is set and
``slice_of(line)`` differs from ``i_slice_id``. A refused request never issues.

.. list-table::
   :header-rows: 1

   * - Request
     - Answer
   * - core read, misrouted
     - ERR response on ``o_err_rsp_*``, misroute logged
   * - core reserved opcode
     - ERR response, logged only when it is also misrouted
   * - core or stash write, misrouted
     - both data beats taken and dropped, then an ERR completion, misroute logged
   * - stash read or reserved opcode
     - ERR completion, no data taken, logged only when it is also misrouted

``o_misroute`` pulses once per logged request with its line on ``o_misroute_line``, one per cycle.
When both ports refuse a request in the same cycle, the second is logged in a later cycle. An entry
is freed only after its log pulse.

For a stash the mode is sampled at accept: ``op.stash`` is set unless the mode is off, and
``op.hint`` is ``i_sreq_hint`` when the mode is LLC plus hint or the reserved value 3.

Starvation bound
================

Weights alone cannot bound the wait of one entry, because woken entries of its class go ahead of
it and can come back after every tracker close. Each entry therefore counts the cycles in which it
is eligible and is not picked. At 128 such cycles the entry becomes urgent, and urgent entries are
picked oldest first ahead of the weighted round robin. The count is cleared when the entry is
picked.

Let ``N = RD_CREDITS + WB_CREDITS + ST_CREDITS + MT_DEPTH``. An RD, WB, ST or MT entry that stays
eligible is picked within ``128 + N - 1`` consecutive cycles, not counting cycles in which a class
IN operation is picked. At the default sizes ``N = 36`` and the bound is 163 cycles, whatever the
weights. The argument:

- after at most 128 counted cycles the entry is urgent;
- from then on every counted cycle picks an urgent entry at least as old as this one, and each of
  the at most ``N - 1`` older entries is picked once. A picked entry needs another 128 cycles to
  become urgent again, which is longer than the rest of the wait, provided that fewer than
  ``128 - N + 1`` class IN operations are picked meanwhile.

Class IN has strict priority and is bounded by its own source (fill errors, ``IN_DEPTH`` entries).
The bound is checked by an assertion in every RD, WB, ST and MT entry, with a counter that is
cleared whenever the entry is not eligible or is picked and that does not advance in class IN
cycles.

The line and set rules leave the bound as it is, because they only make an entry ineligible and
the bound counts eligible cycles. They cannot deadlock either. Every hold points to an older entry
that waits for a tracker close or for a write-back entry to be freed. Those events come from the
memory side and from class IN, which is never held, so the oldest waiter always wakes and is
issued again within the bound, which releases the entries held behind it.

Assertions
==========

.. list-table::
   :header-rows: 1

   * - Module
     - Checks
   * - ``awl_ingress``
     - no RD, WB or ST issue while an older entry of its line waits after ``RET_LINE_BUSY``; no
       issue that may allocate while an older entry of its set waits after ``RET_SET_FULL``; the
       wait flags of the entries equal a separate record of returns and issues, against which the
       two rules are checked with a direct compare of lines; the issue register and the entry in
       PICK agree
   * - ``awl_ingress_accept``
     - a request always finds a free entry of its class; maintenance and internal operations stay
       valid and stable until taken
   * - ``awl_ingress_entries``
     - a commit names an entry in PIPE; a slot release names a committed write that waits for
       one; write data only for entries in DATA
   * - ``awl_ingress_issue``
     - no issue to a stalled tag bank; no two operations to one line in P0 to P4 (maintenance
       excepted)
   * - ``awl_ingress_answer``
     - error response and both completions stay stable until taken
   * - ``awl_ingress_credit``
     - owed credits plus entries in use or freed in the previous cycle never exceed the class
       size; no credit before initialization has ended
   * - ``awl_ingress_entry``
     - starvation bound
   * - ``awl_ingress_resv``
     - no free entry holds a reservation; each reserved count equals the number of its holders
   * - ``awl_ingress_order``
     - at most one entry accepted per port and cycle
   * - ``awl_ingress_pick``
     - at most one entry picked, only an eligible one, and some entry picked whenever one is
       eligible
   * - ``awl_ingress_wdata``
     - ``last`` on beat 1 only; never more waiting writes than slots; slot numbers in range; beat 1
       only for a waiting write

Two cover points show that the rules were exercised: a READY entry that is held
(``awl_ingress_entry``), and an issue dropped by the hold check alone (``awl_ingress_issue``).
Two more show a pool with more than one holder (``awl_ingress_resv``).

Timing
======

The unit alone was synthesized with ``make pnr-synth-awl_ingress`` (256 sets, the clock of 2,083
ps and the port delays of ``syn/constraint.sdc``, ideal clock) and timed with OpenSTA on the
synthesized netlist at the slow corner.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - WNS (ps)
     - TNS (ps)
     - Worst setup path
     - Credit counters (ps)
   * - free counted in its own cycle
     - 53,580
     - -330
     - -1,205
     - ``i_creq_opcode[1]`` to ``u_credit.owed_r[9]``
     - -330, 5 endpoints failing
   * - free counted one cycle later
     - 53,422
     - 0 (worst slack +135)
     - 0
     - ``i_commit[185]`` to ``u_resv.o_p3_rank[13]``
     - +759, from ``i_rst_n``

The failing path ran from the core opcode through the accept decode and the next state of a WB
entry, whose free output was taken from that next state, and then through the population count
and the add of the WB counter. One net after the opcode decode drives 17 to 19 loads unbuffered
and took about 475 ps of it. With the free registered, that path ends at ``free_now_r`` in
``awl_ingress_credit`` with +144 ps, and the counters are fed only by flops and the reset.
At full size (``make synth``, eighth run) that endpoint still failed by 3 ps, since the next state
of the entry stayed on the path. The counter now takes a free as the difference between the free
vector and its copy of the previous cycle, so the path starts at the entry state flops. A credit
still leaves at the same cycle as before. With this change we ran ``credits_classes``,
``corner_credit_cycling``, ``credit_return``, ``random_traffic``, ``smoke_paths``,
``reset_mid_traffic`` and ``stash_modes`` (13 runs, all passed), and ``make pnr-synth-awl_ingress``
gave 53,904 cells. The unit was not timed alone after the change, and in the ninth full-size
``make synth`` its worst path had +128 ps.

In both runs the hold check before clock tree synthesis showed -7 ps (TNS -7,633 ps), which the
credit change does not touch. ``scripts/synth_timing.tcl`` stops at its section of worst paths by
unit when the top is ``awl_ingress``, because it looks for instances ``u_core.*`` that this top
does not have, so the paths above were reported with ``report_checks`` on the same netlist.

The full-size synthesis then put the worst path of the slice in this unit, from ``i_creq_opcode``
to the state of an entry (+35 ps in the twelfth ``make synth``), and the layout of the unit ended
global routing at -10.7 ps. Three changes take the late inputs off the long chains:

- The lowest free entry of each core class is found from the free vector alone, and the opcode
  only chooses between the read and the write-back candidate. The slot of a write is taken from
  the write-back candidate.
- The same-line shadow of an entry takes the compare with the issue register whether or not that
  op issued, and the P1 valid confirms bit 0 a cycle later (``shadow``), so the issue valid, which
  a stall drives late, no longer reaches the state of every entry.
- The pick finds the order of every pair of entries of a class (woken first, then idle tag bank,
  then older) beside the eligibility, so that the first entry of a class is one reduction over the
  eligible entries ahead of it.

The cycles seen at the ports are unchanged. In the thirteenth ``make synth`` the worst path ending
in the unit has +359 ps, and the layout ended global routing at +30.5 ps, with the 30 ps setup
margin of ``syn/config.mk``. The whole test list passed on this RTL, without coverage
(244 runs), before the merge.

Verification status
===================

The unit has no testbench of its own, except its write-data buffer ``awl_ingress_wdata``, which
the data unit testbench builds alone at one, two and eight slots in its six ``wdata``
configurations (section "Write data in RAM" below). Verilator ``--lint-only -Wall`` and slang were run on the unit alone
at the default parameters and at small credit counts, and on the whole slice at the default,
layout and formal parameters. Yosys elaboration of the slice found no latch, loop, undriven or
multiply driven net. Its behaviour, including the starvation and issue rule assertions, is checked
by the top-level tests.

With the line and set rules in place we ran these top-level tests, which all passed:

- at the small size, ``cex_line_order``, ``cex_set_order``, ``cex_class_order``, ``cex_reserve``,
  ``cex_wake_from_issue``, ``random_traffic`` (seeds 1 to 4), ``credits_classes``,
  ``corner_credit_cycling``, ``corner_last_resource``, ``review_part_full_wb_full``,
  ``reset_mid_traffic`` (seeds 1 and 2), ``smoke_paths``, ``p1_line_sleeper`` and
  ``p2_set_sleeper``;
- at full size, ``smoke_paths``, ``corner_set_all_held`` and the three performance tests.

The cover points were hit in ``p1_line_sleeper``, ``p2_set_sleeper``, ``cex_line_order``,
``cex_set_order`` and ``random_traffic`` (seed 1). The issue dropped by the hold check was seen in
all of them except the two ``cex`` tests.

After the change to one reservation per waiter and the split into the present modules, we ran
these tests again with ``dv/run_tests.sh``, with the testbench C++ built at ``-O0``
(``TB_CXX_OPT``), and all passed:

- at the small size, ``cex_reserve``, ``cex_reserve_counts_p4``, ``cex_single_reservation``,
  ``cex_wake_from_issue``, ``cex_line_order``, ``cex_set_order``, ``cex_class_order``,
  ``p1_line_sleeper``, ``p2_set_sleeper``, ``review_part_full_wb_full``,
  ``corner_last_resource``, ``corner_credit_cycling``, ``credits_classes``, ``arb_weights``,
  ``random_traffic`` (seeds 1 to 4), ``reset_mid_traffic`` (seeds 1 and 2) and ``smoke_paths``;
- at full size, ``smoke_paths``, ``corner_set_all_held``, ``perf_read_hits``,
  ``perf_stream_miss`` and ``perf_isolation`` (C++ at ``-O1``).

In ``cex_single_reservation`` the read was returned twice for the write-back pool, lost no replay
to a younger request, and was answered in cycle 234, while the fill that the holding write waited
for came back in cycle 2150. The cover points were not read from these runs.

``perf_stream_miss`` fell from 0.485 lines per cycle on the RTL before this change to 0.419 (seed
1, same build options), which still meets the target of 0.40 but with little margin.
``perf_read_hits`` gave 0.500 and ``perf_isolation`` a hit rate of 1.0003 against 1.0000 alone.
The rank of a holder was then counted at issue, so an older holder that committed before the
holder reached P3 was still in it, and its take was counted a second time in P3. We changed the
rank to the count in P2 that section "Reservations" describes and ran ``perf_stream_miss`` (seed 1,
full size) with a testbench-only counter of holder checks in P3 that found a free member. Of 11,496
such checks, the rank counted at issue would have refused 7,957 and the rank counted in P2 refused
1,758. The test then gave 0.444 lines per cycle, so about 40% of the loss was recovered and the
rest remains. Section "Streaming misses" below gives what the rest was measured to be.
``perf_read_hits`` gave 0.500 and ``perf_isolation`` 1.0003 against 1.0000 alone on the same
build.

With the rank counted in P2 we ran, with ``dv/run_tests.sh`` and without coverage, and all passed:

- at the small size, ``cex_reserve``, ``cex_reserve_counts_p4``, ``cex_single_reservation``,
  ``cex_wake_from_issue``, ``p1_line_sleeper``, ``review_part_full_wb_full``,
  ``corner_last_resource``, ``random_traffic`` (seeds 1 to 4) and the tag pipeline unit testbench
  in its four configurations;
- at full size, ``perf_stream_miss``, ``perf_read_hits``, ``perf_isolation``,
  ``corner_set_all_held`` and ``smoke_paths``, from one build that also held the counter above,
  and ``perf_stream_miss`` (0.444) and ``perf_read_hits`` (0.500) again from a build without it.

The other tests of the list were not run right after this change, and every test of the list
passed in the later CI runs (top-level test plan, section "Status").

After the freed entries were registered before the credit counters and the two entry vector
functions moved into ``awl_ingress_pkg``, ``make lint`` and ``make elab`` passed, and these tests
passed without coverage, from ``dv/run_tests.sh`` or, for the last four full-size runs, from the
same full-size testbench binary run by hand with the options that ``dv/run_tests.sh`` gives it:

- at the small size, ``smoke_paths``, ``credits_classes``, ``credit_return``,
  ``corner_credit_cycling``, ``ingress_starvation``, ``reset_mid_traffic`` (seeds 1 and 2),
  ``random_traffic`` (seeds 1 to 4), the three ``review`` tests, every ``cex`` test of the list,
  ``p1_line_sleeper``, ``p2_set_sleeper``, ``arb_weights`` and ``stash_mode_accept``;
- at full size, ``smoke_paths``, ``reset_mid_traffic``, ``perf_read_hits`` (0.500 lines per
  cycle), ``perf_stream_miss`` (0.444), ``perf_isolation`` (1.0000 against 1.0000 alone),
  ``random_traffic_full`` (seed 5) and ``reset_first_cycle``.

Streaming misses
----------------

Streaming read misses are limited by AXI R and the fill buffers, not by the reservations. We
measured this with a probe bound into the testbench from a scratch file that is not in the
repository, at full size on the RTL before the R input stage, when the read ID was the tracker
number mod 16. In ``perf_stream_miss`` (0.444 lines per cycle on that RTL) the memory had a burst
ready in every cycle of the window, and the whole loss was R beats refused while the fill buffer
of their ID was still busy with the previous burst of that ID. How close those bursts came was set
by the tracker order that the warm-up left. The reservations cost no throughput there: on average
0.02 holders were asleep, because a close came every 2.25 cycles and woke them, and a tracker kept
for a holder waited 3.8 cycles for it. Read IDs are now given in rotation (memory port notes,
section "Read channel"), so the bursts of one ID are 16 ARs apart whatever the tracker order. The
probe was not run on the present RTL. ``perf_stream_slices`` measures the streams of several slice
IDs and starts, and the README gives its figures.

Write data in RAM
=================

Each write class keeps its line data in two ``awl_ram_2p`` of ``SLOTS`` rows by 288 bits, one per
beat, 8 x 288 at the default credits. A row holds 256 data bits followed by 32 byte enables. A
write-data beat is written into the RAM of its beat in the cycle it is accepted, so
``o_cwd_ready`` and ``o_swd_ready`` keep their rules. The arrays are under 4,096 bits each and are
kept in macros with ``ALWAYS_MACROS``, because a write mask of the beat number would fan out to
all 576 bits. The full-line flags stay in flops. A class of one slot (``WB_CREDITS`` or
``ST_CREDITS`` of 1) keeps RAMs of two rows, whose second row is never used, so that the RAM
address is one bit wide. The formal build has ``ST_CREDITS = 1``, and the ``wdata_one``
configurations of the data unit testbench build the buffer with one slot.

A beat of a full-line write is stored with all 32 byte enables set, whatever the port carries.
The flag comes from the request (a write accepted in the same cycle) or from the flop of its slot.
It is applied at the beat write rather than at the slot read because the slot number comes late
from the slot pick of ``awl_data`` and already drives the read address of every macro. A flag
selected by it in front of the read register failed the full-size timing.

``awl_data`` reads a slot with ``i_slot_rd_valid``, ``i_slot_rd_cls`` and ``i_slot_rd_slot``.
Only the RAM of that class is read. ``o_slot_rd_data`` and ``o_slot_rd_be`` follow in the next
cycle from the RAM of the class registered at the read. The line holds until the next slot
read. ``i_slot_release`` arrives in the cycle the line is delivered, one cycle after the
read, so slot freeing and credits are unchanged.

A slot is read only after both of its beats have arrived and its write has committed, and it is
written again only after it has been freed and taken by a new write, at least two cycles after the
read. A read and a beat write of one row therefore never fall in the same cycle, and an assertion
in ``awl_ingress_wdata`` checks this.

The data unit testbench has a configuration for ``awl_ingress_wdata`` alone (data unit notes,
section "Unit testbench"). It reads slots while beats land in other slots, full-line and partial,
checks each line and its byte enables in the cycle after the read and again in every cycle until
the next read, and runs on the behavioural wrapper and on the synthesis copy of the wrapper over
its macro models. A directed test puts full-line and partial writes on one slot in turn, sends
the beat 0 of a full-line write into an empty queue, and pushes full-line writes behind writes
that wait for data. Full-line writes carry byte enables that are not all set, and they must read
back with all of them set. The testbench runs at eight, two and one slots. At one slot a write
never waits behind another and no beat lands while the slot is read, so the checks that need a
second slot are skipped there, each with a printed reason, and every write rewrites the row whose
line the read port is still showing.
