=====================
Tag pipeline notes
=====================

``awl_tagpipe`` makes one lookup decision per cycle for every operation that the slice serves. It
holds the tag array in four one-port banks, picks victims by tier and 2-bit RRIP, reserves the
trackers, write-back entries and data bank slots that a decision needs, and sends the decision to
every other unit as one ``commit_t`` record. The behaviour seen by the other units is fixed in the
slice interface document (sections "Pipeline", "Reservation and return", "Commit record", "Tag row
format", "Partitions" and "Victim choice").

Stages
======

The pipeline never stalls. An operation issued in cycle ``c`` commits in cycle ``c + 4``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - set and tag bank from ``op.line``, bank read, ``o_part_pid``
   * - P1
     - tag RAM access, partition entry registered, search launched on ``o_lk_*``, the bank's row
       write buffer searched for the set
   * - P2
     - row out (the buffered row when the buffer held the set), per-way tag compare, parity check
       and tier code, range compare of ``op.way`` and of ``op.line`` for maintenance,
       ``o_stash_pid``, set compares against the operations ahead and the newest same-set entry
       as a one-hot
   * - P3
     - forwarding, outcome, candidate ways, one victim pick, reservation, new row
   * - P4
     - ``o_commit``, row write into the bank or its buffer, replay check of merges and forwards

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``awl_tagpipe.sv``
     - stage registers, tag banks, initialization walk, forwarding window, commit output
   * - ``awl_tagpipe_wbuf.sv``
     - row write buffer of one bank and its RAM port
   * - ``awl_tagpipe_keys.sv``
     - P2 per-way compare, parity and tier
   * - ``awl_tagpipe_decide.sv``
     - P3 outcome, victim, new row and commit record
   * - ``awl_tagpipe_fwd.sv``
     - P3 forwarding of the newest same-set row, held ways and the window checks of the search
   * - ``awl_tagpipe_resv.sv``
     - P3 choice of a free tracker and write-back entry, reservation check, free counts
       registered in P2
   * - ``awl_tagpipe_pick.sv``
     - maximum of the candidate scores, lowest way on a tie, as a balanced tree
   * - ``awl_tagpipe_first.sv``
     - lowest set bit of a vector and a flag for two or more, as a balanced tree

Tag banks
=========

Each bank is an ``awl_ram_sp`` of ``SETS / 4`` rows (two rows at ``SETS = 4``) holding the whole
row of a set, ``tag_row_w(WAYS, SET_W)`` bits. The package functions ``tag_entry_w`` and
``tag_row_w`` give the widths of a way and of a row, and a way holds ``TAG_STATE_W`` (11) state
bits after its tag. In one cycle a bank is read, or written, or idle.

Row writes come from P4 and go through the bank's row write buffer, which holds one row:

- A row write to a bank that is not read in that cycle goes straight to the RAM, and a buffered
  copy of the same row is dropped because it is older.
- A row write to a bank that is read in that cycle goes into the buffer. A buffered copy of the
  same row is overwritten, so the buffer never holds a row twice.
- In a cycle with neither a read nor a row write, the bank writes one buffered row.
- A row that did not change is not written.

A read launched in P0 looks in the buffer in P1, and the buffered row replaces the RAM data in P2.
No buffered row drains in the read cycle, so the buffer seen in P1 holds every row committed up to
the read cycle that had not reached the RAM before it. Rows committed after the read cycle are in
the forwarding window. The pipeline protocol model found that a row read must merge the buffer in
this way, and that the window must then reach back to the cycle after the read.

P1 registers only the hit and the slot of the buffer search, and P2 reads the row from that slot.
In between, a valid slot can only be overwritten by a newer copy of the same row, and the commit
that wrote it is in the window of the operation anyway.

``o_tag_bank_busy[b]`` is set while the buffer of bank ``b`` holds a row. ``o_tag_bank_stall[b]``
is set when the buffer holds a row and P4 writes a row to that bank, that is when a read of the
bank in this cycle would leave no room. The buffer once held two rows. One is enough for a lookup
per cycle, because issue moves to another bank while one is stalled (see Results), and each row
of buffer costs about 720 flops at 256 sets. Both are decodes of registers, so ``awl_ingress``
can use them in the cycle of issue.

Initialization
--------------

After reset every bank writes an invalid row at every address, one address per cycle, all four
banks in parallel. ``o_init_done`` rises after ``SETS / 4`` cycles. An invalid way is stored as
tag 0, valid 0, dirty 0, owner 0, RRPV 3, so both of its parity bits are 0. Every way that is
dropped later (invalidate, fill error, parity repair) is written the same way. The walk writes
the P4 row register, which holds the invalid row from reset until the walk ends, so the buffers
need no write data of their own for it.

Forwarding
==========

The window holds the operation in P4 and the two that committed before it (P5 and P6). An entry
keeps the state bits of every way of its new row (``TAG_STATE_W`` each), the one tag that it
changed with its way, its per-way tier codes and parity flags, the ways whose tag it changed, the
way it allocated and whether a tracker now holds that way, whether its own line lies in the
maintenance range, the tracker and write-back entry it took, and the line of that entry. Only P4
keeps its whole row, for the row write. P2 compares its set with the operations that will be in
P4 to P6 one cycle later, so P3 only selects.

An operation changes at most one tag: the victim it allocates, or the way it drops. P3 takes the
state bits of every way from the newest window entry of the same set, and the tags from the raw
row with the tag change of each same-set entry laid over it, oldest first. This is the newest row,
because every commit before the window is already in the raw row. Every entry is usable, also
that of an operation that was returned, because such an entry carries the state it forwarded and
no tag change. The tag match from P2 is cleared for every way whose tag a same-set entry replaced
or dropped. The operations in the window never touch the line of the operation in P3, because of
the same-line issue rule, so no new match can appear. Held ways are the search result plus the
ways allocated with a tracker by same-set window entries.

For a maintenance operation the range compare of the way comes from P2, unless a same-set window
entry allocated that way, in which case the allocating operation's own range bit is used.

Decision
========

The outcomes are those of the slice interface document. The unit adds these rules.

- A row in which a way has a parity error is repaired first: the lowest such way is dropped, the
  operation is returned with ``RET_REPLAY`` and ``par_repair``, and it does nothing else.
- Otherwise the first return reason that applies is taken in this order: ``RET_LINE_BUSY``,
  ``RET_REPLAY``, ``RET_SET_FULL``, ``RET_TRK_FULL``, ``RET_WB_FULL``, ``RET_BANK_FULL``.
- A merge or forward is replayed in P3 when a commit in P4 to P6 took its tracker or write-back
  entry, and in P4 when ``i_trk_sealed[trk]``, ``i_trk_free[trk]`` or ``i_wb_free[wb_ref]`` is
  set. The commit in P7 is left out because the search already saw it, and the entry that it took
  for a dirty victim is the right one for a read of that victim's line.
- A read or write is returned with ``RET_LINE_BUSY`` when a commit in P4 to P6 allocated a
  write-back entry for its line (the line was that commit's dirty victim or was cleaned). The
  search could not see that entry.
- A read miss waits for a partial write-back entry (``trk_wait_wb``) only while that entry is the
  one the search found. When a commit in P4 to P6, or this miss for its own victim, took the same
  entry again, the old entry has had its B and there is nothing to wait for.
- A maintenance operation on a held way is returned with ``RET_LINE_BUSY`` whether or not the way
  matches.
- Mode 3 of a partition entry is enforced as quota.
- Way mask bits at or above ``WAYS`` are dropped when P1 registers the partition entry, so the
  candidate ways, the empty-mask test (``base_any``) and the pick see only ways that exist. A miss
  whose mask is left empty does not allocate. Were the dropped bits counted in ``base_any``, it
  would find no candidate and be returned with ``RET_SET_FULL`` at every replay.

Reservation
-----------

The lowest free tracker and write-back entry are taken from ``i_trk_free`` and ``i_wb_free`` less
the one that P4 takes. Whether the operation may take it follows the reservation rule of the slice
interface document, with counts that are registered one cycle ahead so that P3 holds no population
count:

- ``avail`` is the number of free members in the cycle before P3, less one when the operation
  then in P4 took a member;
- ``need`` is ``i_p3_rank.trk`` when the operation holds a reservation of the pool, and
  ``i_resv_trk_count`` of the P3 cycle otherwise, plus one when the operation in P4 takes a member
  or, for a holder, when ``i_p3_rank.trk_p4`` is set;
- the member may be taken when one is free after the P4 take and ``avail > need``.

The write-back pool is checked the same way. The reservation bits travel with the operation from P0
to P3. They cannot change meanwhile, because a reservation is taken and dropped only by a commit of
its own entry.

``awl_ingress_resv`` counts the rank in P2 and registers it, so P3 compares two registered counts
and adds one bit. In P2 it counts the older holders other than the operations then in P3 and P4,
which it knows from the entry numbers of the issue shadow. It adds one when the commit of that
cycle returns an older entry that keeps or gets a reservation of the pool, and it flags the
operation then in P3 when that is an older holder. A holder whose take is already in ``avail`` is
therefore never in the rank. Two cases still delay an operation by a cycle: a member freed in the
cycle before P3, and an older holder in P4 that commits without taking a member. The second is
followed by the wake of the sleepers of that pool.

Bank slots are counted per data bank from ``i_bank_q_free`` less the commands of the P4 commit to the
same bank. These commands take a slot each: ``bank_rd_wb``, ``bank_rd_rsp``, ``bank_wr_full``,
``bank_wr_part`` and ``wb_fwd``. An operation needs at most two.

The vectors are used as they arrive. We rely on the free and sealed vectors of ``awl_mshr`` and on
``o_bank_q_free`` of ``awl_data`` reflecting a commit of cycle ``c`` from cycle ``c + 1``.

Victim and row change
---------------------

Each way has a 4-bit score, ``{3 - tier, RRPV}``. Invalid ways have tier 0, and their RRPV counts
as 3, so they win. The pick takes the highest score among the candidates and the lowest way on a
tie. The candidates other than the victim are aged by ``3 - RRPV(victim)``, saturating at 3.
Maintenance operations never change RRPV.

Parity injection flips the stored tag parity bit of the way that is hit or allocated, in the first
row write of an operation that hits or allocates after ``i_inj_parity`` rises.
``o_inj_parity_done`` pulses with that commit. A second injection is not taken until
``i_inj_parity`` has fallen.

Timing
======

P3 holds a loop of one cycle. An operation that follows another of the same set takes its row
from the P4 register, so the forwarding select, the pick, the outcome and the row change of one
operation must fit between two P4 rows. We keep that loop short as follows.

- P2 registers the newest same-set window entry as a one-hot (``p3_newest_r``) with a flag for
  none (``p3_none_r``), so the state bits, tier codes and parity flags pass through one AND-OR.
  ``p3_eq_r`` still drives the tag overlay, the kill mask and the held ways, which take every
  same-set entry.
- The pick tree gives the victim as a one-hot beside its index, and the lowest hit way and the
  lowest bad way are found as one-hot vectors. The row change of a way is selected by these bits,
  without an index compare.
- The state parity of a changed way is the parity of its valid and owner bits, which only an
  allocation changes, with the new dirty and RRPV bits added last. An allocated way takes the
  parity of its new state, which depends on the operation alone.
- The dirty bit of the victim is the last input of the outcome. The return reason is formed for a
  clean and for a dirty victim, and the victim selects one.
- The rank arrives from ``awl_ingress`` late in the cycle, so the reservation check compares it
  with the registered free count less the P4 count, rather than adding that count to the rank.
  The free counts are sums in a tree.

In P4 the free and sealed vectors of ``awl_mshr`` decide whether a merge or forward is replayed,
and the replay changes the commit record at the output in the same cycle. P3 registers the
tracker and write-back entry of the search as one-hot vectors (``p4_merge_trk_r`` and
``p4_fwd_wb_r``), so the check is an AND-OR of each vector. A replay sets ``ret`` and ``reason``
and clears only the fields that a merge or forward sets (``set``, ``way``, ``trk_merge``,
``trk``, ``wb_kind``, ``wb``, ``wb_line``, ``wb_fwd``, ``wb_ref`` and ``occ_dec_pid``), because
every other field of such a commit is already 0. The record at the port is the same as before.

No register stage was added, and every port keeps its cycle.

Measured timing
---------------

We synthesized the unit alone at 256 sets (``make pnr-synth-awl_tagpipe``) and timed the netlist
at WC with ``syn/constraint.sdc`` and an ideal clock, through the flow's ``run`` target, once with
``scripts/synth_timing.tcl`` and once with a report of the worst path to every endpoint. The
table gives the worst path of each group before and after the changes above. Hold is 15.9 ps
before and after, before any hold repair.

.. list-table::
   :header-rows: 1

   * - Group
     - Logic
     - Before
     - After
   * - ``i_trk_free`` to ``o_commit``
     - replay check of P4, port to port
     - 273.8 ps
     - 328.6 ps
   * - P3 to ``p4_row_r``
     - forwarding, pick, outcome, row change
     - 278.5 ps from ``p3_eq_r``
     - 435.7 ps from ``i_p3_rank``, 528.8 ps from ``p3_newest_r``
   * - P3 to ``p4_commit_r``
     - outcome and commit record
     - 295.7 ps
     - 452.3 ps
   * - P3 to the window flags
     - parity flags, kill mask and tier codes of the new row
     - 303.5 ps
     - 436.7 ps
   * - ``i_trk_free`` to ``u_resv.trk_avail_r``
     - free count
     - 317.3 ps
     - 520.6 ps
   * - ``p2_bank_r`` to ``p3_tier_r``
     - bank select and owner tier in P2
     - 339.8 ps
     - 604.1 ps

The worst slack of the unit went from 273.8 ps to 328.6 ps, with 51,675 cells against 53,168.

A layout of the RTL before these changes (``make pnr-awl_tagpipe`` with the setup repair margin
of 30 ps and the 30% die of ``syn/config.mk``) had +37.3 ps of setup slack after detailed
placement, +30.9 ps after clock tree synthesis and +28.6 ps after global routing, each time on a
path from ``p3_eq_r`` to ``p4_row_r``, and no hold violation. It had reached detailed routing when
these figures were read. The RTL of this section has not been laid out.

On this RTL we ran ``dv/unit/tagpipe/run.sh`` with seed 1, and all 80 tests passed with a lookup
rate of 1.000 for each stream and the same buffer and stall counts as before. The formal tasks
whose harness contains the unit (``trk``, ``trk_cover``, every ``evict`` task and every
``progress`` task, with ``FORMAL_JOBS=2``) all ended as the sby file expects, and the 62 runs of
the ``small`` configuration of the test list passed (``dv/run_tests.sh`` with two jobs and no
coverage). The mutant rows ``M01``, ``M02``, ``M04``, ``M05`` and ``M06`` moved to other lines
of their files and were run again: four were killed, and ``M05`` was proved equivalent again.
The ``full`` and ``one_credit`` runs of the test list, the performance tests and the full-size
``make synth`` were not run.

Assertions
==========

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - ``p_issue_after_init``
     - no operation during the initialization walk
   * - ``p_issue_op_legal``
     - a legal opcode, maintenance opcodes only in the maintenance class and ``OP_FILL_ERR`` only
       in the internal class
   * - ``p_one_commit_per_issue``, ``p_no_commit_without_issue``
     - one commit four cycles after each issue, and none otherwise
   * - ``p_return_has_no_effect``
     - a returned operation has no action and no row write, a parity repair apart
   * - ``p_repair_drops_one_way``
     - a parity repair changes exactly the way it reports
   * - ``p_alloc_in_candidates``
     - an allocation is within the candidate ways
   * - ``p_alloc_in_mask``
     - an allocation is into a way below ``WAYS`` that the partition entry as issued allows,
       checked against the whole 16-bit mask carried from P1 to P4 beside the pipeline
   * - ``p_set_full_has_way``
     - ``RET_SET_FULL`` only for an entry in mode off or with a mask bit set below ``WAYS``
   * - ``p_one_tracker_per_way``
     - no allocation into a set and way that an open tracker holds, from the unit's own record of
       its allocations
   * - ``p_row_is_forward_plus_change``
     - the row written equals the forwarded row outside the ways this operation changed
   * - ``p_search_finds_line``, ``p_search_finds_ways``
     - a search result hits every tracker of its line and reports every way held in its set, from
       the unit's own record of allocations and of ``i_trk_free``
   * - ``p_way_in_range``
     - maintenance and fill error ways exist
   * - ``p_newest_is_first_same_set``
     - the one-hot of the newest same-set entry and its flag for none agree with ``p3_eq_r``
   * - ``p_replay_select_is_search``
     - the one-hot tracker and entry in P4 are those of the merge or forward in ``p4_commit_r``
   * - ``p_replay_keeps_only_op``
     - a replayed commit carries its operation, ``ret`` and ``RET_REPLAY``, and nothing else
   * - ``p_no_overflow``, ``p_one_copy_per_row``, ``p_no_access_in_init`` (``awl_tagpipe_wbuf``)
     - the row write buffer never drops a write and never holds a row twice

The eviction proof of the note "Formal proofs" (section "Eviction") reads the tag RAM contents,
the row write buffers, the window entries and the stage registers of this unit by their
hierarchical names, so a change to any of them means redoing its invariants.

Unit testbench
==============

``dv/unit/tagpipe/run.sh`` builds ``awl_tagpipe_tb`` with Verilator in four configurations and
runs each with random initial state. The testbench drives the issue port and stands in for the
other units: trackers that seal and close after random delays and sometimes fail their fill
(which sends ``OP_FILL_ERR``), write-back entries with random B and forward delays, data bank
queues that drain at random, a constant partition table and constant partition flags. The issue
emulation follows the issue rules of ``awl_ingress``, prefers banks that are not busy among 16
waiting entries, never issues to a stalled bank, and keeps the reservations as ``awl_ingress``
does: every operation returned for want of a tracker or write-back entry holds one until it
commits, each issue carries its holder bits, and each operation in P3 gets its rank from the holders
of that cycle, with the holder counts one cycle after each change.

A reference model of the tag array, written from the specification, computes the expected commit
record of every operation from the rows of all earlier commits and the inputs that the operation
saw, and compares every meaningful field. The held ways of the model are the search result plus
the allocations of every commit since the search, not a window of fixed depth. At the end of each
test the model rows are compared with ``g_bank[b].u_ram.mem`` and the occupancy from the commit
records with the valid lines per owner.

.. list-table::
   :header-rows: 1

   * - Configuration
     - ``SETS``, ``WAYS``, ``TRACKERS``, ``WB_ENTRIES``
     - Tests
   * - ``small``
     - 16, 4, 8, 4
     - initialization, same-set pairs at distances 1 to 5 (write hit then miss, miss then miss,
       miss then hit), the operation ahead taking the last write-back entry or tracker with a hit
       right behind, all ways held, merges with a fifth reader and a seal under a merge, parity
       injection, way masks with bits at or above ``WAYS``, random traffic over 8 and 32 tags,
       random traffic on one tag bank
   * - ``wide``
     - 16, 16, 16, 8
     - as ``small``, without the masks above ``WAYS``, which 16 ways cannot hold
   * - ``formal_size``
     - 4, 4, 4, 4
     - as ``small``
   * - ``full``
     - 2048, 16, 64, 16
     - lookup rate for random, sequential and stride-4 streams of allocating read misses, random
       traffic, random traffic on one tag bank

The lookup rate is measured over 5,500 cycles after 500 cycles of warm-up. The data bank queues are
kept empty in these three tests, because the rate of the data banks is not the subject, and the
data bank issue rule of ``awl_ingress`` is therefore not applied.

In ``mask_above_ways`` three partitions have masks with bits only at or above ``WAYS``, one in
way-mask mode and two in quota mode, below and at the maximum. A read, a full-line write and a
full-line stash of each must miss without allocating and without being returned. A partition in
way-mask mode with way 1 and the bits above must put all of ``WAYS + 2`` misses of one set into
way 1, and a partition in mode off with the bits above must fill every way of a set.

Results
-------

We ran ``dv/unit/tagpipe/run.sh`` with seed 1 on the RTL with one-row write buffers and compact
window entries, and again with the search assertions ``p_search_finds_line`` and
``p_search_finds_ways`` added. All 78 tests passed both times, 24 in each of ``small``, ``wide``
and ``formal_size``, and 6 in ``full``, with the same lookup figures. With two-row buffers the counts were the same except that no bank ever stalled. With
one row, a bank stalls in 373 cycles of the random stream, and issue takes another bank in each
of them.

.. list-table::
   :header-rows: 1

   * - Stream (``full``)
     - Lookups per cycle
     - Cycles with a buffered row
     - Cycles with a bank stall
   * - random sets
     - 1.000
     - 1,852
     - 373
   * - sequential sets
     - 1.000
     - 368
     - 0
   * - stride-4 sets
     - 1.000
     - 344
     - 0

Each of the following faults, put one at a time into a copy of an earlier revision of the RTL
(before the parity repair rule), made the ``small`` run fail: no forwarding, no use of the
buffered row, no held ways from the window, no P4 take in the tracker pick, no match clear for
replaced ways, no aging, no reservation rule, no bank stall, a pick that prefers the higher way on
a tie. On the final RTL, dropping the write-back line check of the window, and shortening the
window check to P4 and P5, each made it fail too. On the RTL with compact window entries, taking
no tag change from the window, and taking the state of the oldest same-set entry instead of the
newest, each made 22 of the 24 ``small`` tests fail.

With the mask checks added (``p_alloc_in_mask``, ``p_set_full_has_way`` and ``mask_above_ways``)
we ran ``dv/unit/tagpipe/run.sh`` with seed 1 again. All 80 tests passed, 25 in each of ``small``
and ``formal_size``, 24 in ``wide`` and 6 in ``full``. These top-level tests passed as well
(``dv/run_tests.sh``, 15 runs): ``part_mode_changes`` with seeds 1 and 2, ``part_commit_atomic``,
``part_no_allocation``, ``corner_mask_shrink``, ``victim_quota`` in both configurations,
``victim_tiers_traffic`` with seeds 1 and 2, ``stash_quota_hints``, ``registers`` and
``random_traffic`` with seeds 1 to 4. Two faults were put into copies of the RTL, one at a time,
and run in ``small``:

- ``base_any`` also set by mask bits at or above ``WAYS``. ``mask_above_ways`` failed on
  ``RET_SET_FULL`` against the model, and ``p_set_full_has_way`` fired. With ``mask_above_ways``
  left out, ``random_few_lines`` failed too and kept replaying until the run was stopped. Its
  random masks always have a bit below ``WAYS`` or none at all, so it can only have reached the
  fault through a quota partition at its maximum with no own line in the set.
- every way allowed in every mode. ``mask_above_ways`` failed against the model, and
  ``p_alloc_in_mask`` fired. ``p_alloc_in_candidates`` cannot see this fault, because the
  candidates are built from the same allowed ways.

Size
====

``make pnr`` lays the unit out whole at 256 sets, because it is under the 60,000 cells of one
layout. Its layouts are given in the synthesis note (section "Unit layouts") and under Timing.
Each figure below is the flow's synthesis of the module alone at ``AWL_SETS=256``
(``make pnr-synth-<module>``), with the widths of ``syn/config.mk``.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Flops
     - Macros
   * - ``awl_tagpipe``, with two-row buffers and whole rows in the window
     - 79,615
     - 13,379
     - 12
   * - ``awl_tagpipe``, before the changes of section Timing
     - 53,168
     - 8,780
     - 12
   * - ``awl_tagpipe``
     - 51,675
     - 8,867
     - 12
   * - ``awl_tagpipe_decide``
     - 11,060
     - 0
     - 0
   * - ``awl_tagpipe_wbuf``
     - 4,256
     - 727
     - 0

The ``awl_tagpipe`` count was taken again with the search assertions in the RTL, which synthesis
does not read, and it is unchanged. ``awl_tagpipe_decide`` is all logic and has no clock port,
so its synthesis ends when the flow reads the SDC, after the cell count has been written. It
cannot be laid out alone, which the unit layout does not need.

The 4,599 flops that went between the first two rows are the second slot of each write buffer with its address and valid
bit (4 x 727), the whole rows of the window entries in P5 and P6 less the state bits and changed
tag that every entry keeps now (971), and the register that carried a buffered row from P1 to P2
(720). Of the flops left, 2,880 are the output registers of the four tag RAM wrappers.

The cut costs no target. On the cut RTL the performance tests at full size (``dv/run_tests.sh
perf_read_hits perf_stream_miss perf_isolation``) gave 0.500 lines per cycle of read hits, 0.444
lines per cycle of streaming misses and 1.0000 of partition B's solo hit rate, as before, and the
top-level tests ``smoke_paths``, ``random_traffic``, ``corner_set_all_held``,
``corner_same_set_pairs``, ``corner_mask_shrink``, ``cex_window``, ``cex_window_depth`` and
``review_part_full_wb_full`` passed.

With the search assertions added, the performance tests gave the same three figures, and these
top-level tests passed (``dv/run_tests.sh`` with one job, 34 runs): ``smoke_paths`` in both
configurations, ``random_traffic`` with seeds 1 to 4, ``random_traffic_full`` with seed 5,
``victim_quota`` in both configurations, ``maint_bound``, ``maint_bound_urgent``,
``maint_range_edges``, ``maint_held_way``, ``part_commit_atomic``, ``stash_modes``,
``stash_mode_accept``, ``stash_quota_hints``, ``stash_hit_hints``, every ``cex_*`` test and every
``review_*`` test of the test list.

The row that a buffer holds stays whole, because the tag macros have no write mask and a buffered
row is written to the RAM in one cycle without a read. We kept the stage registers in
``awl_tagpipe`` itself rather than moving them into a sub-module, because the unit is under the
60,000 cells of one layout.

Known limits
============

- The RTL was written before the pipeline protocol model had reported. Its findings were checked
  against the RTL afterwards and are met, but the model leaves out parity repair, maintenance,
  partitions and bank slots.
- The forwarding select, the candidate mask, the pick, the reservation and the row rebuild are in
  one stage, and the replay check of P4 is on a path from input ports to output ports. Before the
  row storage was cut, the full-size ``make synth`` gave P3 267 ps of slack on its worst path
  (``p3_eq_r`` to the window row). The ninth full-size ``make synth`` gave the unit 332 ps on its
  worst path (the P3 operation to the P4 row), on the RTL before the changes of section Timing,
  which the full-size synthesis has not been run on.
- Each tag RAM wrapper registers its whole row on the way out (720 flops per bank at 256 sets),
  although only one bank is read per cycle. A wrapper option that leaves the output register to
  the parent would let one register after the bank select serve all four banks and save about
  2,160 flops. The wrapper is shared with the other units and has not been changed.
