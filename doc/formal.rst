=============
Formal proofs
=============

We prove the three properties of the requirements with SymbiYosys at ``SETS = 4``, ``WAYS = 4``
and ``TRACKERS = 4``. One tracker per line, the accounting of write-back entries and the eviction
half of "no write-back lost" are proved for every reachable state by k-induction, each on a
harness of the units that the property depends on. The response bound is a bounded model check on
the whole slice.

``make formal`` runs every task of ``formal/awl.sby``, ``FORMAL_JOBS`` processes at a time (one
per core by default), with work directories under ``build/formal/``. Yosys reads the RTL through
``rtl/awl.f`` with ``read_slang`` and ``SYNTHESIS`` defined, so the simulation assertions of the
units are not part of the proofs. The target fails on a counterexample, an induction that does
not close, an unreached cover, a reach task that does not fail, a missing tool, or a task that
runs past its time-out of one hour. The time-out is long because the machines are shared, and it
only catches a hang.

Harnesses
=========

.. list-table::
   :header-rows: 1

   * - Harness
     - Units
     - Driven by the harness
   * - ``formal/awl_formal_trk.sv``
     - ``awl_tagpipe``, ``awl_mshr_trk``
     - the issue port under the issue rules, the partition, data bank and configuration inputs
       (free), the write-back entries (free), fill and close events under the tracker rules
   * - ``formal/awl_formal_evict.sv``
     - ``awl_tagpipe``
     - the issue port under the issue rules, search results and held ways under the search rules
       from a record of open trackers, invalidates of failed fills for trackers of that record,
       the partition, data bank, configuration and write-back inputs (free)
   * - ``formal/awl_formal_wb.sv``
     - ``awl_mshr_wb``, ``awl_axi``
     - the commit record under the tag pipeline's write-back rules, line store readiness and
       forward reads under the line store rules, a line store that returns each beat as its
       entry and beat number, AXI AW and W ready (free), B once per burst after its last W beat
   * - ``formal/awl_formal_top.sv``
     - ``awl_top``
     - the core port under the credit rules, an AXI memory, the stash and APB ports idle

The three unit harnesses share ``formal/awl_formal_env.sv``. It holds the single reset cycle, the
record of the last issues, the issue rules of ``awl_ingress`` as assumptions, and the checker with
its core and stash ports tied off. The tag pipeline and tracker harnesses keep six and four
issues, and the write-back harness leaves the issue port idle, so its rules are never applied
there. The harnesses refer to the checker as ``u_env.u_check``.

The checker ``formal/awl_formal_check.sv`` holds the properties. It watches the commit record,
the tracker and write-back free vectors, the AXI write channels and the core and stash ports, and
keeps its own records, so a property never trusts the state that it checks. Every harness uses it
with the same ports that the testbench connects.

Properties
==========

.. list-table::
   :header-rows: 1

   * - Task
     - Assertion
     - Says
   * - ``trk``
     - ``a_one_tracker_per_line``
     - no two open trackers hold the same line address. A tracker's line is taken from the commit
       that allocated it, and it is open while its bit of ``o_trk_free`` is low
   * - ``wb``
     - ``a_wb_aw_owed``
     - every AW is owed: its entry was allocated by a commit and has sent no AW since, and the
       address is the entry's line
   * - ``wb``
     - ``a_wb_w_owed``
     - every W beat belongs to an accepted AW, two beats per burst in AW order, ``WLAST`` on the
       second
   * - ``wb``
     - ``a_wb_w_data`` (harness)
     - every W beat carries the line store beat of the entry whose burst is due
   * - ``wb``
     - ``a_wb_b_owed``
     - every B names an entry whose AW and W have been sent and that has had no B yet
   * - ``wb``
     - ``a_wb_free_after_b``
     - a write-back entry is freed only after its B
   * - ``evict``
     - ``a_wb_evict_written``
     - a commit that evicts a dirty line allocates a write-back entry for that line and reads the
       line into the entry's store
   * - ``evict``
     - ``a_wb_clean_written``
     - a clean that keeps its line (a ``WB_CLEAN`` write-back without ``evict``) names a valid
       dirty way, reads it into the store of its entry and gives the entry that way's line
   * - ``evict``
     - ``a_wb_evict_dirty``
     - a victim write-back (``WB_VICTIM``), or a ``WB_CLEAN`` write-back with ``evict`` (an
       invalidate), is taken only by a commit that evicts a dirty line, and it is that line's
   * - ``evict``
     - ``a_wb_install_evicts``
     - a line is installed over a dirty line only by a commit that evicts it
   * - ``evict``
     - ``a_wb_hit_found``
     - a hit names a way that holds its line, so the checker's shadow of the tag array stays exact
   * - ``progress``
     - ``a_rsp_within_bound``
     - a watched core request is answered within ``RSP_BOUND`` cycles of its acceptance (the
       second response beat of a read or reserved opcode, or the completion of a write)
   * - ``progress``
     - ``a_wb_within_bound``
     - a write-back entry gets its B within ``WB_BOUND`` cycles of the commit that allocated it
   * - ``progress_meet``
     - ``a_rsp_within_bound``
     - the first of two reads that meet in one set is answered within ``RSP_BOUND`` cycles of its
       acceptance

Together the ``evict`` and ``wb`` assertions say that no dirty line is lost. A dirty line leaves
the cache, or is made clean in place by a clean, only with a write-back entry of its own line.
Every AW is owed by such an entry and carries its line, the W burst that follows carries that
entry's data, and an entry is freed only after one W burst and its B. The shadow of the tag array
in the checker holds, for every set and way, whether the way is valid, its line and whether it is
dirty. A clean clears the dirty bit of its way in the shadow, and ``a_wb_clean_written`` is what
makes that step sound. A parity repair drops a way without a write-back, which the interface
specification allows and logs, so it is not counted as a loss.

No write-back is duplicated either. The ``wb`` assertions prove that an entry sends one AW, one
W burst and gets one B for each allocation, and ``a_wb_clean_written`` and ``a_wb_evict_dirty``
that a write-back taken from the cache (a clean, an invalidate or a victim) carries a line that
was dirty, so a clean line is never written back.

One tracker per line
====================

The tag pipeline launches its tracker search in P1 and decides in P3, so a search does not see
the commits of the three operations ahead of it. The issue rule of ``awl_ingress`` keeps those
operations off the line, and so the tracker that the search missed cannot exist. The harness
assumes that rule, and the induction is closed by these invariants, written as harness
assertions:

- ``a_trk_history_kept``: the harness's record of the last four issues agrees with the search
  port (P1) and the commit port (P4), and a committed operation has the class of its opcode
- ``a_trk_history_distinct``: no two non-maintenance operations in P1 to P4 share a line
- ``a_trk_search_kept``: an operation in P2 whose line an open tracker holds got a search hit
- ``a_trk_line_kept``: the checker's record of an open tracker's line is the tracker's own line
- ``a_trk_in_kept``, ``a_trk_in_out_kept``: the invalidate of a failed fill held by the ingress
  stand-in, or waiting in the tracker's output register, is that tracker's, with its line and way

They refer to the harness, the checker and ``awl_mshr_trk``, and use only the ports of
``awl_tagpipe``, so the proof does not depend on how the tag pipeline is built inside. The tag
rows, the forwarding window and the victim choice take any value that the RTL can give, so the
proof covers every tag state.

Write-back accounting
=====================

The induction is closed by invariants that match the checker's obligations against the state of
the units:

- ``a_wb_entry_ok``: a busy entry is active in the checker with its line, an entry in
  ``ENTRY_DATA_WAIT`` or ``ENTRY_DATA_READY`` has sent no AW, an issued entry is either in the AW
  buffer of ``awl_axi`` or has sent its AW, an entry whose B is in the ``awl_axi`` output register
  is still issued, and a draining entry has had its B
- ``a_wb_aw_queue_ok``: the AW queue of ``awl_mshr_wb`` holds exactly the ready entries, each once
- ``a_wb_skid_ok``: the AW buffer of ``awl_axi`` holds issued entries with their lines
- ``a_wb_w_order_ok``: the checker's W order is the bursts whose line store reads are done,
  followed by the W order FIFO of ``awl_axi``, and the W slot count matches the beats in flight
- ``a_wb_beats_ok``: the beats in flight, oldest first, are consecutive beats of the checker's
  W order, with their data and ``WLAST``
- ``a_wb_b_ok``: a B in the ``awl_axi`` output register belongs to an issued entry that has had
  its B on the AXI port

Eviction
========

The ``evict`` assertions compare each commit with the checker's shadow of the tag array, so the
induction has to know that the tag pipeline's own copy of every row agrees with the shadow. The
invariants therefore say where each row lives, and they name registers inside ``awl_tagpipe`` by
hierarchical names in the harness: the contents of the tag RAM wrappers, the row write buffers,
the forwarding window and the stage registers. A renamed register breaks the harness, and the
proof has to be redone when the pipeline changes. The shadow in the checker stays the reference
that the properties compare against.

A row agrees with the shadow when each way has the shadow's valid bit and, if valid, its dirty
bit and line. Parity, owner and RRPV bits are left free, so any victim choice and any parity
repair is covered. The window entries of P5 and P6 keep only the state bits of every way and the
one tag that their commit changed. Such an entry agrees with the shadow when the state bits of
each way have the shadow's valid bit and, if valid, its dirty bit, and the changed tag, where its
way is valid, gives the shadow's line.

The harness keeps the old contents of the cells of the commits in P5 and P6. With them it forms
the shadow after the commit in P6 (the shadow with the cell of P5 taken back) and the shadow
before it (with the cell of P6 taken back as well).

- ``a_evict_stored_kept``, ``a_evict_init_quiet``, ``a_evict_init_row_kept``: for every set the
  row in the bank's row write buffer, or in the tag RAM where the buffer does not hold it, agrees
  with the shadow. During the initialization walk nothing is in flight, the shadow is empty, only
  rows that the walk has not reached are exempt, and the row held in P4, which the walk writes, is
  invalid. A buffer has one slot, so it cannot hold a row twice
- ``a_evict_p1_kept``, ``a_evict_p2_kept``: the row that an operation in P1 will get (the row in
  the buffer slot that its search found, or the RAM read data) agrees with the shadow, and the row
  in P2 agrees with the shadow after the commit in P6. P2 reads the buffer slot a cycle after the
  search, and nothing is pushed into a buffer that holds a row, because the bank is then stalled
- ``a_evict_p3_kept``, ``a_evict_p4_kept``, ``a_evict_p4_same_kept``, ``a_evict_p4_tag_kept``:
  the row forwarded in P3 and the new row in P4 agree with the shadow after the commit in P4, as
  does the tag that P4 changed, and a row that P4 does not write agrees with the shadow before it
- ``a_evict_p5_kept``, ``a_evict_p6_kept``: the window entries of P5 and P6 agree with the shadow
  after their own commits
- ``a_evict_p3_match_kept``, ``a_evict_tag_kill_kept``, ``a_evict_p4_kill_kept``,
  ``a_evict_p5_kill_kept``, ``a_evict_p6_kill_kept``: every window entry kills exactly the way
  whose tag it changed, and the commits in P4, P5 and P6 replaced or dropped no line outside the
  ways that they killed. A tag in P3 that no same-set entry changed is therefore still the tag of
  the raw row, and a tag match in P3 that no window entry killed is a match on the forwarded row
- ``a_evict_history_kept``, ``a_evict_history_distinct``, ``a_evict_eq_kept``: the harness's
  record of the last six issues agrees with the stage registers of P1 to P5 and the commit, each
  operation in it is legal, the issue rule holds between every two of them, and the set compares
  of P3 name exactly the window entries of its set
- ``a_evict_trk_way_kept``, ``a_evict_trk_err_kept``: the way of an open tracker holds its line,
  clean, or has been dropped, and a tracker whose fill failed is open and has a way
- ``a_evict_trk_p2_seen``, ``a_evict_trk_p3_seen``: the searches of the operations in P2 and P3
  found every open tracker of their line and every way held in their set, except a way allocated
  by the commit in P5, which the window shows
- ``a_evict_window_p4_kept``, ``a_evict_in_kept``, ``a_evict_alloc_free``: the window entry of P4
  matches its commit, every invalidate of a failed fill in P1 to P4 names a tracker that waits for
  it with its line and way, and an allocation takes a free tracker

The tracker invariants carry the one case that is not local to the row: the invalidate of a failed
fill drops a way without a write-back. That way is clean because no write hits it and no
allocation takes it while its tracker is open.

The harness stands in for ``awl_mshr_trk`` with a record of open trackers (line, set, way and
whether the tracker has a way), written by the commits that allocate them. A tracker may close in
any cycle, and one with a way may fail its fill, after which it stays open until the live commit
of its invalidate. Search results and held ways are free inputs that must include, one cycle after
the search, every open tracker of the line and every way that an open tracker holds in the set.
Extra hits and held ways are allowed because they only return or narrow a decision. The proof
therefore does not depend on the inside of ``awl_mshr_trk``.

The invariants are split into eleven groups. ``evict_history`` holds the history, issue, window
record, initialization and kill bits, ``evict_p4`` the three P4 invariants, ``evict_p56`` the two
entries, and ``evict_kill`` the three kill invariants. Each of the tasks ``evict_history``,
``evict_stored``, ``evict_p1``, ``evict_p2``, ``evict_p3``, ``evict_p4``, ``evict_p56``,
``evict_match``, ``evict_kill``, ``evict_trk_way`` and ``evict_trk_seen`` proves one group by
k-induction, and ``evict`` proves the five ``evict`` assertions of the checker. Every one of
these tasks assumes that all groups held in every earlier cycle. This is sound because together the tasks prove each group in
each cycle from the groups in the cycles before it, so by induction over time every group holds in
every reachable state. With an earlier and slightly weaker set of these invariants, one task with every group
asserted had not finished after 15 minutes with yices or 10 minutes with bitwuzla at an induction
length of 2, and yices had not finished a single group after 5 minutes where bitwuzla took 33
seconds. The eviction tasks therefore use bitwuzla.

Assumptions
===========

Where a harness constrains a unit's inputs, the same rule is an assertion of the slice, so the
top-level tests check it.

.. list-table::
   :header-rows: 1

   * - Harness
     - Assumption
     - Checked in the slice by
   * - ``trk``
     - no issue during the initialization walk
     - ``awl_tagpipe`` ``p_issue_after_init``
   * - ``trk``
     - no issue to a tag bank whose row write buffer is full
     - ``awl_ingress`` ``p_issue_bank_open``
   * - ``trk``
     - no non-maintenance operation on the line of one in P1 to P4
     - ``awl_ingress`` ``p_one_op_per_line``
   * - ``trk``
     - a legal opcode, maintenance opcodes only in the maintenance class, ``OP_FILL_ERR`` only in
       the internal class
     - ``awl_tagpipe`` ``p_issue_op_legal``
   * - ``trk``
     - maintenance and fill error ways below ``WAYS``
     - ``awl_tagpipe`` ``p_way_in_range``
   * - ``trk``
     - an ``OP_FILL_ERR`` operation is the one that the tracker handed over on ``o_in_*`` and
       that has not committed yet
     - ``awl_mshr_trk`` ``p_invalidate_expected`` and ``p_invalidate_matches``, at its commit:
       the tracker waits for it, and it carries the tracker's line and way
   * - ``trk``
     - fill done only for a tracker whose AR was sent, close only for a tracker with a fill
       command taken or a fill error
     - ``awl_mshr_trk`` ``p_fill_expected``, ``p_close_expected``, in the receiving unit, because
       the tracker states are not visible in ``awl_axi`` and ``awl_data``
   * - ``evict``
     - the issue rules of ``trk`` (issue after the initialization walk, to an open bank, one
       non-maintenance operation per line in P1 to P4, legal opcodes and ways)
     - as for ``trk``
   * - ``evict``
     - a search hits every open tracker of its line and reports every way that an open tracker
       holds in its set, one cycle later
     - ``awl_tagpipe`` ``p_search_finds_line``, ``p_search_finds_ways``, from the unit's own
       record of the allocations and of ``i_trk_free``
   * - ``evict``
     - an ``OP_FILL_ERR`` operation names a tracker that failed its fill with a way, with that
       tracker's line and way, and the tracker stays open until the live commit of it
     - ``awl_mshr_trk`` ``p_invalidate_expected`` and ``p_invalidate_matches``: the tracker waits
       at the commit, and the commit carries its line and way
   * - ``wb``
     - an allocation takes a free entry, never a second entry for a line, and a forward reads a
       busy full-line entry of its line whose count is not at its maximum
     - ``awl_mshr_wb`` ``p_alloc_free``, ``p_one_entry_per_line``, ``p_forward_legal``,
       ``p_forward_count_range``
   * - ``wb``
     - data ready only for an entry waiting for it, a forward read only while one is owed
     - ``awl_mshr_wb`` ``p_ready_expected``, ``p_forward_count_positive``
   * - ``wb``
     - B once per burst, after its last W beat, in any order and after any delay
     - the AXI protocol (memory side)
   * - slice
     - one reset cycle, then none, and a constant ``i_slice_id``
     - none needed
   * - slice
     - a core request only with a credit of its class, write data two beats per accepted write
       in request order and never withheld for two cycles in a row
     - the interface specification's credit and data rules
   * - slice
     - the watched request's source and tag not reused on its answer channel until it is answered
     - the interface specification
   * - ``progress_meet``
     - no read tag reused until the cycle after its answer
     - none, because a requester that reuses a tag in flight cannot tell its answers apart
   * - ``progress_meet``
     - only reads, at most two, the first in the first cycle with a read credit and the second by
       cycle 12, both to set 0 of slice 0
     - none, a limit of the check (see "Meeting reads")

The ``evict_reach`` task adds that an issued line lies in the low ``LINE_SPAN = 4`` bits, so
that 16 lines meet on the 4 sets within its depth. The proof tasks take every line.

Progress environment
====================

The ``progress`` task narrows the slice's environment so that its bound fits in the depth that the
solver reaches on the whole slice:

- only the core port is used, the stash port and APB are idle, so registers and the partition
  table keep their reset values and no maintenance runs
- partition 0, source 0 and two tags
- at most ``MAX_OUT = 1`` core request outstanding
- every ready is high and every response is OKAY
- the memory offers R exactly ``R_LAT = 2`` cycles after AR and B exactly ``B_LAT = 2`` cycles
  after the last W beat, bursts of different IDs in any order
- the slice has ``WB_ENTRIES = 2`` and two read, two write and one stash credit. The interface
  specification allows 4 to 16 write-back entries, so these tasks run the slice below its
  specified range, to keep the state space small. Nothing here shows that the results carry
  over to four or more entries.
- only a request accepted by cycle ``WATCH_BY = 5`` is watched, counting the first cycle out of
  reset as cycle 0

Data inputs are tied to zero and data outputs are left open, so the data paths drop out of the
model. The harness also asserts the slice rules that the environment relies on: every credited
request is accepted at once, and an AR or AW never uses an ID whose burst is still open.

With these limits the watched request is alone in the slice and the cache is still empty when it
arrives. The task checks every opcode and line of such a request.

Meeting reads
-------------

The ``progress_meet`` task keeps that environment and lets a second read meet the first:

- at most ``REQUESTS = 2`` core reads in the trace and ``MAX_OUT = 2`` outstanding, both accepted
  by cycle ``ACCEPT_BY = 12``
- the first read is presented in the first cycle in which the slice holds a read credit (cycle 4),
  and the second in any later cycle up to ``ACCEPT_BY``, or never
- both lines lie in set 0 of slice 0 and differ at most in line address bits 2 and 7, which fold
  into one bit of the slice hash, so the reads go to one line or to two lines of one set
- a tag is not reused until the cycle after its answer
- only the first read is watched

Within these limits the second read can merge into the first read's tracker, be returned with
``RET_REPLAY`` when that tracker seals and replay, hit after the first read's fill, or miss on a
second way of the set. It competes with the first read for issue, the memory's R channel (bursts
of different IDs in any order), the fill path and the response port. Only the merge is shown by a
reach task. The bound holds for the first read whatever the second does. Set 0 stands for every
set, because the four tag banks and the four data banks are copies of one another.

``progress_meet_merge`` shows a whole merge within the same depth. It lets either read be watched
and fails when a watched read that merged into the tracker of the other read is answered. Its
bounds are raised to 64 cycles, so only the reach assertion can fail.

Writes were left out after a first run that allowed every opcode but the reserved one. In a trace
that it found, a partial write accepted in cycle 4 was followed by a read of the same line in cycle
5. The read committed first (cycle 11), because requests of different classes are not ordered
before they commit, and missed. The write was returned with ``RET_LINE_BUSY`` in cycle 16, slept
until the read's tracker closed in cycle 25 and issued again in cycle 27. That run found the first
request still unanswered 26 cycles after its acceptance at frame 32, where it was stopped.

Results
=======

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Induction length or depth
     - Bound (cycles)
     - Result
     - Cover or reach, step
     - Wall time
   * - ``trk``
     - ``smtbmc yices``, k-induction
     - 5
     - none
     - proved
     - ``trk_cover``
     - 13 min 11 s
   * - ``trk_cover``
     - ``smtbmc yices``
     - 10
     - none
     - reached
     - two trackers open on one set, 9
     - 11 min 5 s
   * - ``wb``
     - ``smtbmc yices``, k-induction
     - 4
     - none
     - proved
     - ``wb_cover``
     - 12 min 7 s
   * - ``wb_cover``
     - ``smtbmc yices``
     - 14
     - none
     - reached
     - a B received, 11, an entry freed after its B and taken again, 13
     - 14 min 1 s
   * - ``evict``
     - ``smtbmc bitwuzla``, k-induction
     - 2
     - none
     - proved
     - ``evict_reach``
     - 1 min 27 s, alone
   * - ``evict_history`` to ``evict_trk_seen`` (11 tasks)
     - ``smtbmc bitwuzla``, k-induction
     - 2
     - none
     - proved
     - ``evict_reach``
     - 44 s to 4 min 39 s, alone
   * - ``evict_reach``
     - ``abc bmc3``
     - 10
     - none
     - fails as expected
     - a dirty line evicted into a write-back entry, 7
     - 14 min 18 s
   * - ``progress``
     - ``abc bmc3``
     - 30
     - ``RSP_BOUND = 22``, ``WB_BOUND = 16``
     - no counterexample, bounded
     - ``progress_reach``
     - 16 min 59 s
   * - ``progress_reach``
     - ``abc bmc3``
     - 30
     - none
     - fails as expected
     - the watched read answered from its fill, 26
     - 16 min 46 s
   * - ``progress_meet``
     - ``abc bmc3``
     - 31
     - ``RSP_BOUND = 24``
     - no counterexample, bounded
     - ``progress_meet_merge``
     - 8 min 46 s
   * - ``progress_meet_merge``
     - ``abc bmc3``
     - 31
     - none
     - fails as expected
     - a read merged into the other read's tracker answered, 28
     - 8 min 46 s

The wall times are those of one ``make formal FORMAL_JOBS=2`` on the shared 8-core machine while
other jobs kept its load average near 30, and they include the wait for a free process slot. The
whole run took 17 min 2 s. Run alone with ``time`` on the same machine, ``trk`` took 1 min 40 s of
CPU time, ``wb`` 20 s and ``progress`` 4 min 7 s, model builds included. On the idle machine
the whole target later took 248 seconds in a CI run (see below).

The ``progress_meet`` rows are from a later run of ``make formal FORMAL_TASKS="progress_meet
progress_meet_merge" FORMAL_JOBS=2`` at a load average between 25 and 30, which took 8 min 48 s,
with 5 min 39 s and 6 min 5 s of CPU time. An earlier run of ``make formal
FORMAL_TASKS="progress progress_reach progress_meet progress_meet_merge" FORMAL_JOBS=3``, with
``RSP_BOUND = 26`` at depth 33 for both meeting tasks and a load average between 30 and 40, passed
in 28 min 41 s, and there its tasks used 10 min 26 s, 12 min 48 s, 11 min 7 s and 13 min 17 s of
CPU time in that order. Each meeting task costs about as much as ``progress``.

The eviction tasks were added later and timed separately. ``make formal FORMAL_TASKS="trk
trk_cover evict evict_history evict_stored evict_p1 evict_p2 evict_p3 evict_p4 evict_p56
evict_match evict_kill evict_trk_way evict_trk_seen evict_reach" FORMAL_JOBS=3`` passed in 14 min
21 s with 502 s of CPU time in all, at a load average near 35 (the ``evict_reach`` wall time above
is from this run). The proof tasks were then run one at a time with ``time`` at a load average
near 30:

.. list-table::
   :header-rows: 1

   * - Task
     - CPU time
     - Wall time
   * - ``evict``
     - 16 s
     - 1 min 27 s
   * - ``evict_history``
     - 12 s
     - 1 min 0 s
   * - ``evict_stored``
     - 15 s
     - 1 min 7 s
   * - ``evict_p1``
     - 11 s
     - 44 s
   * - ``evict_p2``
     - 13 s
     - 50 s
   * - ``evict_p3``
     - 32 s
     - 2 min 23 s
   * - ``evict_p4``
     - 18 s
     - 1 min 18 s
   * - ``evict_p56``
     - 15 s
     - 1 min 2 s
   * - ``evict_match``
     - 60 s
     - 4 min 39 s

``evict_kill``, ``evict_trk_way``, ``evict_trk_seen`` and ``evict_reach`` were not timed alone.

The figures above are from the tag pipeline with two-row write buffers and whole rows in the
window. After the invariants were redone for one-row buffers and compact window entries, ``make
formal FORMAL_JOBS=1`` ran all 21 tasks and passed in 32 min 51 s of wall time and 20.9 CPU
minutes, at a load average near 14 on the shared 8-core machine. Every proof was proved, every
cover reached, and the three reach tasks failed as expected. The twelve eviction proof tasks ran
one after another in 4 min 20 s of wall time and 135 s of process time, and no single one took
more than a minute.

After the reset, the issue history, the issue rules and the checker tie-offs moved into
``formal/awl_formal_env.sv``, the 17 tasks of the three unit harnesses were run again with ``sby
-j 1`` and passed in the same way, in 14 min 39 s of wall time and 8.5 CPU minutes, models
included. Process times per task, against the run before the move:

.. list-table::
   :header-rows: 1

   * - Tasks
     - Before
     - With the shared environment
   * - twelve eviction proof tasks
     - 135 s
     - 128 s
   * - ``wb_cover``
     - 37 s
     - 34 s
   * - ``trk_cover``
     - 65 s
     - 71 s

The differences are within what the load of the shared machine gives, so the move costs nothing
in the proofs. The two planted faults of ``awl_tagpipe_decide`` (see below) were run against the
moved harness as well and are caught on the same assertions. The four progress tasks do not use
the environment module. They ran beside these in a second ``sby -j 1`` on the same tree and gave
the same results as before, in 19 min 56 s of wall time and 12.7 CPU minutes.

In the CI runs of this release with ``JOBS=8``, ``make formal`` ran all 21 tasks with
``FORMAL_JOBS=8`` on the 8-core machine and passed each time: in 192 seconds (20.2 CPU minutes,
load average near 6), in 248 seconds (22.7 CPU minutes, machine otherwise idle) and, in the last
run, in 5.0 minutes (19.2 CPU minutes, load average 6 to 16). After the CI run with ``JOBS=4``,
``make formal FORMAL_JOBS=2`` was run by hand in the same clone on the loaded machine and passed
in 18.5 minutes (20.8 CPU minutes). The top-level test plan (Run time) gives these runs.

An induction length of ``k`` means that the assertions holding in ``k`` consecutive states imply
them in the next. A bounded task with depth ``D`` checks ``D`` cycles,
the reset cycle first. Counting the first cycle out of reset as cycle 0, a request accepted in
cycle ``c`` is checked for its whole bound ``B`` when ``c + B + 3 <= D``, which with ``D = 30``
and ``B = 22`` is every watched request (``WATCH_BY = 5``). A write-back entry allocated in cycle
``c`` is checked for ``WB_BOUND = 16`` when ``c <= 11``. In ``progress_meet`` the watched read is
accepted in cycle 4, so ``D = 31`` covers ``B = 24``. No write-back entry is taken there, because
the cache starts empty and only reads arrive. The same task with ``RSP_BOUND = 22`` and depth 29
fails at frame 28, with the first read still unanswered 22 cycles after its acceptance, so the
second read can delay the first past the bound of a lone read. ``RSP_BOUND = 23`` was not tried.

The bounded tasks keep counterexamples as AIGER witness files (``engine_0/trace.aiw``), because
replaying them through ``yosys-smtbmc`` does not match the memories of the bit-level model. A
waveform is made with ``yosys-witness aiw2yw`` and the task's ``model/design_aiger.ywa``, then
``sim -r <trace>.yw -scope <harness> -vcd <file>`` on ``model/design_prep.il`` after ``flatten``.

Each of these faults, put into a copy of the RTL, makes its task fail. Both are caught by the
induction step, because the base case of length 5 or 4 is too short to reach them:

- the tracker search in ``awl_mshr_trk`` ignores tracker 0: ``trk`` fails on
  ``a_trk_search_kept``
- a write-back entry goes from ``ENTRY_DATA_READY`` to ``ENTRY_DRAINING`` on its AW, skipping
  the wait for B: ``wb`` fails on ``a_wb_entry_ok``

Two faults in ``awl_tagpipe_decide`` were tried against the eviction tasks in the same way, and
both are caught by the induction step of length 2:

- a dirty victim no longer reads its line into the write-back entry (``bank_rd_wb`` set by
  maintenance only): ``evict`` fails on ``a_wb_evict_written``
- the victim may be a way held by a tracker (``cand = base``): ``evict_trk_way`` fails on
  ``a_evict_trk_way_kept``

Both faults were put into a copy again after the invariants were redone for the one-row write
buffers and the compact window entries, and each failed its task on the same assertion in the
induction step.

With ``a_wb_clean_written`` and ``a_wb_evict_dirty`` in the checker, ``make formal
FORMAL_TASKS="evict wb wb_cover" FORMAL_JOBS=2`` passed: ``evict`` was proved by k-induction at
length 2 (80 s of wall time, 37 s of process time), ``wb`` was proved (54 s), and ``wb_cover``
reached ``c_b_received`` in step 11 and ``c_entry_reused`` in step 13 (96 s). The other eviction
tasks do not read the two assertions and were not run again. In simulation, where the checker
asserts them as ``p_wb_clean_written`` and ``p_wb_evict_dirty``, ``COVERAGE=0 JOBS=2 bash
dv/run_tests.sh smoke_paths maint_range_edges review_maint_clean_done maint_held_way
random_traffic`` passed its 9 runs.

Three more faults in ``awl_tagpipe_decide``, on the write-backs that a commit takes, were tried
against ``evict`` with ``make formal FORMAL_TASKS=evict FORMAL_JOBS=1``, each in a copy of the
tree with ``a_wb_clean_written`` and ``a_wb_evict_dirty`` in the checker. In each case sby ended
with ``UNKNOWN``: the base case of two cycles passed and the induction step failed on the
assertion named below. The catch therefore rests on the induction step with the invariant groups
assumed, not on a trace from reset.

- a clean takes a wrong tag (the low tag bit inverted when ``is_clean``): fails on
  ``a_wb_clean_written``. A fault of the same kind, the tag of the next way for cleans only,
  passed ``evict`` before ``a_wb_clean_written`` was added, because the shadow cleared the dirty
  bit of any clean. Simulation caught it in ``maint_range_edges``.
- every maintenance write-back takes the tag of the next way (``fwd_row[WAY_W'(target + 1'b1)]``
  in place of ``fwd_row[target]``): fails on ``a_wb_clean_written``
- every valid victim takes a write-back, dirty or not (``victim_dirty = alloc && good[victim]``):
  fails on ``a_wb_evict_dirty``. The same fault passed ``evict`` before ``a_wb_evict_dirty``
  was added.

A third fault, which raised the release of write-back entry 1 in ``ENTRY_ISSUED`` without its B,
left ``wb`` passing. It changes only ``o_release`` and ``o_evt_free``, which no write-back
property reads, and it would let a waiting read miss send its AR before the B. That ordering is
asserted in simulation (``p_no_read_behind_write`` of ``awl_mshr``) and is not one of the proved
properties.

Wider bounded checks did not finish in the time allowed per task, on the loaded machine:

- the slice with two requests outstanding, ``RSP_BOUND = 24`` and ``WATCH_BY = 4`` (depth 30
  needed) reached frame 26 after 188 seconds of ``bmc3``, each frame taking about 1.7 times the
  one before, and was stopped
- the meeting environment with any opcode but the reserved one, the second request accepted by
  cycle 10 and either request watched: ``bmc3 -a`` on one assertion per age from 18 to 47 found
  each age ``k`` first at frame ``k + 6`` up to ``k = 26`` at frame 32, so no bound up to 26
  holds there. Frame 32 ended after 20 minutes, each frame taking about 1.4 times the one before.
  Watching only the first request (second request by cycle 12) gave the same ages at the same
  frames, up to frame 32 after 19 minutes
- on that model, neither replacing undefined values and initial states by zero nor reducing the
  model with ``scorr`` and ``dc2`` of ``yosys-abc`` (9,727 flops left of 11,817) changed the
  growth of the frame times, and ``pdr`` on the reduced model reached frame 7 in 4.5 minutes

Simulation
==========

The checker holds the properties as concurrent SVA (``p_*``), which are compiled when ``FORMAL``
is not defined, and the testbench instantiates it beside ``u_dut`` in every top-level test. In
simulation ``i_watch_core`` and ``i_watch_stash`` are tied high, so the checker follows the next
request accepted after the previous one was answered, and ``RSP_BOUND`` and ``WB_BOUND`` are
20,000 cycles. The harness invariants of the induction proofs are not in the testbench, because
they describe the harnesses' stand-ins. The assumptions that constrain a unit are assertions of
the unit that the table above names, and they run in every test.

After adding ``p_issue_op_legal`` to ``awl_tagpipe`` and ``p_invalidate_matches`` to
``awl_mshr_trk`` we ran ``smoke_paths`` (seed 1), ``random_traffic`` (seeds 1 to 4),
``reset_mid_traffic`` (seeds 1 and 2), ``corner_wb_read_race`` and ``axi_errors`` (seed 1) in the
small configuration (16 sets, 4 ways, 8 trackers, 4 write-back entries), built without coverage
and with ``TB_CXX_OPT=-O0``. All nine passed and no assertion fired.

After adding ``p_search_finds_line`` and ``p_search_finds_ways`` to ``awl_tagpipe`` we ran
``dv/unit/tagpipe/run.sh`` in the ``small`` and ``formal_size`` configurations (seed 1, without
coverage). All 48 tests passed and neither assertion fired. A later ``make test`` with
``JOBS=2`` ran every test of the list, at both sizes, and every unit testbench with all of these
assertions, and all 199 runs of that time passed.

Not proved
==========

- The eviction proof covers ``awl_tagpipe`` with the trackers replaced by the record described
  under "Eviction". It holds for the slice where ``p_search_finds_line``,
  ``p_search_finds_ways``, ``p_invalidate_expected`` and ``p_invalidate_matches`` hold, which
  the top-level tests check but nothing proves.
- The response bound is checked for a request alone in the slice and accepted within the first
  six cycles after reset (``progress``), and for the first of two reads that meet in one set
  (``progress_meet``), in the narrow environments above. No bound is established for the second
  of two meeting requests, or for a write that meets a read, which sleeps until the read's
  tracker closes. Those need a depth past 35 frames, and ``bmc3`` on the whole slice took about 20
  minutes to reach frame 32. The interface specification lets an entry wait 128 eligible cycles
  before it becomes urgent, so a bound that holds under any traffic is several hundred cycles,
  far past that depth.
- The ``trk`` harness leaves the write-back entries free and the ``wb`` harness leaves the
  trackers and the read side of ``awl_axi`` out. Free inputs only add behaviour, so the proofs
  hold for the slice where the named assertions hold.
- APB is idle in the slice harness, so maintenance, partition table updates, enforcement modes,
  weights other than the reset values and error injection are not covered by ``progress``. Reset
  happens only before the trace in every harness.
