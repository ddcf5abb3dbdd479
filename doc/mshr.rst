=====================
Tracker unit notes
=====================

``awl_mshr`` keeps the line miss trackers and the bookkeeping of the write-back buffer. It answers
the tag pipeline's searches, asks ``awl_axi`` for AR and AW, hands complete fills to ``awl_data``
as fill commands, and sends the internal operation that drops the way of a failed fill. The data of
the write-back buffer lives in the line store of ``awl_data``. Only the state of each entry is kept
here. Port behaviour is fixed in the slice interface document (sections "Where requests meet",
"Memory port", "Errors", "Reservation and return", "Commit record" and "Trackers, write-back
entries and memory").

The fields that the searches and the tracker states use in every cycle are held in flops: the line
address, set, way, state, reader count, write-back reference and error flag of each tracker, and
every field of the write-back entries. The partition of each tracker stays in flops as well, for
the invalidate. The fields that only the fill command reads, one tracker at a time, sit in two
payload RAMs with one ``awl_ram_2p`` row per tracker: a copy of the line, set and way in one, and
the four readers of 14 bits in the other. The fill buffer of each tracker is also read only by the
fill command, but it is kept in flops, because the fill report writes it in cycles in which a
commit can hold the write port of the RAMs.

Trackers
========

A tracker is allocated by a commit with ``trk_alloc`` and holds the line, set, way, partition and
up to four readers in merge order. It moves through these states:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves on
   * - ``TRK_FREE``
     - free
     - ``trk_alloc``
   * - ``TRK_WAIT_WB``
     - AR held for write-back entry ``wb_ref``
     - that entry being freed
   * - ``TRK_AR_PEND``
     - AR to send
     - picked into the AR register
   * - ``TRK_AR_OUT``
     - in the AR register
     - ``o_ar_valid`` and ``i_ar_ready``
   * - ``TRK_AR_SENT``
     - AR sent
     - ``i_fill_done_valid``
   * - ``TRK_SEALED``
     - fill arrived, no more readers
     - picked into the fill command register
   * - ``TRK_FILL_OUT``
     - in the fill command register
     - ``o_fill_valid`` and ``i_fill_ready``
   * - ``TRK_FILLING``
     - fill command taken
     - ``i_fill_closed_valid``, which closes the tracker
   * - ``TRK_ERR_PEND``, ``TRK_ERR_OUT``, ``TRK_ERR_WAIT``
     - failed fill with a way: invalidate to send, in the register, sent
     - commit of ``OP_FILL_ERR`` for this tracker, which closes it

A tracker is open in every state but ``TRK_FREE``. It is mergeable in ``TRK_WAIT_WB`` to
``TRK_AR_SENT`` with fewer than four readers, and sealed from ``TRK_SEALED`` on. It holds its way,
for the held-way search, until it closes. This matters after a failed fill, because the
``OP_FILL_ERR`` operation must find the way still owned by the failed line.

The commit record arrives late in the cycle, because the tag pipeline returns a merge or forward
at P4 from the tracker and entry state of this unit. We therefore keep the allocation out of the
next-state logic:

- An allocation does not write ``state_r``. It sets the tracker's bit of ``new_r``, and
  ``new_wait_r`` records the wait decision (one register for all trackers, since a commit
  allocates at most one). In the next cycle a tracker with its ``new_r`` bit set and ``state_r``
  at ``TRK_FREE`` reads as ``TRK_WAIT_WB`` or ``TRK_AR_PEND``. Every reader of the state (the
  searches, ``o_trk_free``, ``o_trk_sealed``, the picks and the next-state logic) uses this
  decode, so the ports see the same cycle as before.
- Only the allocated tracker loads the line, set, way, partition and write-back reference of the
  commit. Its load enable is its bit of the allocation decode that sets ``new_r``, and the
  enable never passes through the next-state logic. A free tracker also holds a reader count of
  one.
- The wait decision compares the commit's line with every write-back entry and then selects
  entry ``wb_ref``, so the late ``wb_ref`` selects one bit rather than a line address.

So the tracker index, ``trk_alloc`` and ``ret`` of an allocation reach the ``new_r`` bit and the
field flops of one tracker through the index decode, and a merge reaches the reader count through
one multiplexer. The ``OP_FILL_ERR`` commit still closes its tracker through ``state_r``, because
its tracker and opcode are taken from the operation, which the tag pipeline does not change when
it returns the operation, so only ``ret`` is late there.

A new tracker with ``trk_wait_wb`` waits only when entry ``wb_ref`` still holds its line and is
not freed in the commit cycle. The entry may have been freed, and even taken for another line,
since the search two cycles earlier. The wait ends when the entry is freed, which for a partial
entry is the cycle its B arrives. A full-line entry is never waited for in normal operation,
because reads forward from it instead.

Write-back entries
==================

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves on
   * - ``ENTRY_FREE``
     - free
     - ``wb_alloc``
   * - ``ENTRY_DATA_WAIT``
     - line store not yet written
     - ``i_wb_ready_valid``
   * - ``ENTRY_DATA_READY``
     - queued for AW
     - ``o_aw_valid`` and ``i_aw_ready``
   * - ``ENTRY_ISSUED``
     - B awaited
     - ``i_b_valid``, to ``ENTRY_FREE`` or ``ENTRY_DRAINING``
   * - ``ENTRY_DRAINING``
     - B arrived, forwards still to be read
     - forward count reaching zero

Each entry counts its forwards, up by one at every commit with ``wb_fwd`` for it and down by one
at every ``i_fwd_done_valid`` for it. An entry is freed in the cycle that its B has arrived (in
this cycle or earlier) and its count after this cycle's changes is zero, unless a forward to it
commits in that cycle. ``o_lk_wb_fwd_ok`` is set for a full-line entry in ``ENTRY_DATA_WAIT`` to
``ENTRY_ISSUED``. A write-around entry never forwards.

Payload RAM
===========

The payload is held in two RAMs of ``TRACKERS`` rows each, ``u_fields`` with ``trk_fields_t``
(line, set, way and way flag, 58 bits) and ``u_readers`` with ``trk_readers_t`` (four readers,
56 bits). At 64 trackers the synthesis wrapper puts each on one ``fakeregfile_64x64`` macro. Where
the two together come to 4,096 bits or less, as in the smaller test sizes, both stay in flops.

- An allocation writes the fields row and its reader into every reader slot. A merge writes only
  the slot after the last reader, under the write mask. There is one commit per cycle, so the one
  write port of each RAM is enough.
- The fields RAM is written on ``trk_alloc`` with a full mask. The reader mask is taken from the
  state of the tracker named by the commit (every slot when it is free, the slot after the last
  reader when it is open), not from ``trk_alloc``, because that mask drives 56 macro pins. A
  write finds its tracker free for an allocation and open for a merge (``p_alloc_free``,
  ``p_merge_limit``).
- The fill command is the only reader. The tracker picked for the command is read in the cycle of
  the pick, and the command register holds only the tracker, reader count, error flag and fill
  buffer. The line, set, way and readers of ``o_fill`` come straight from the RAM output, which
  holds until the next read. The next pick waits until the command is taken, so the command is
  stable while it is stalled and one command can still be issued per cycle.
- A merge into a tracker is never written in the cycle that the tracker is read, because it is
  sealed then and a merge into a sealed tracker is returned at P4. ``p_payload_read_not_written``
  checks this, because a read of the row being written returns the old contents.

Timing
======

Every output is a register or a decode of registers. The table gives the cycle in which an
output reflects an input event of cycle ``c``.

.. list-table::
   :header-rows: 1

   * - Event in cycle ``c``
     - Output
     - Cycle
   * - ``i_lk_valid``
     - ``o_lk_*``, from the state at the start of cycle ``c``
     - ``c + 1``
   * - commit, fill done, fill closed, B, data ready, forward done
     - ``o_trk_free``, ``o_trk_sealed``, ``o_wb_free`` and the search state
     - ``c + 1``
   * - a tracker closes, an entry is freed
     - one pulse on ``o_evt_trk_close``, ``o_evt_wb_free``
     - ``c + 1``
   * - ``i_fill_done_valid`` with ``i_fill_done_err``
     - ``o_rd_err``, ``o_rd_err_line``
     - ``c + 1``
   * - ``i_b_valid`` with ``i_b_err``
     - ``o_wr_err``, ``o_wr_err_line``
     - ``c + 1``
   * - ``i_fill_done_valid``
     - earliest ``o_fill_valid`` for the tracker
     - ``c + 2``
   * - ``i_wb_ready_valid``
     - earliest ``o_aw_valid`` for the entry
     - ``c + 1``

Because a tracker is picked for its fill command no earlier than the cycle after it sealed, a
reader merged in the sealing cycle is in the command. A merge one cycle later would find
``o_trk_sealed`` set at P4 and be returned.

Requests
========

AR, fill commands and invalidates each have one output register, reloaded in the cycle it is
taken, so each can issue one request per cycle. The tracker is picked by a two-level round robin
(``awl_mshr_pick``): groups of eight trackers, a round-robin pointer among the groups and one
within each group. A waiting tracker is picked within ``8 * ceil(TRACKERS / 8)`` picks.

AR, the invalidate and the read error report take the line address from the flops through one
shared 64-to-1 read. The error report takes it first, since it is due in the next
cycle, then the invalidate, then AR. AR loses a cycle only when a failed fill is reported or an
invalidate is loaded, which happens only after read errors.

AW requests are served in the order in which the entries' data became ready, from a FIFO of entry
numbers, so ``o_aw_*`` comes straight from the FIFO head.

``awl_axi`` gives read IDs in rotation, and each read ID has its own fill buffer, so the buffer that
holds a line does not follow from the tracker number. A tracker keeps the read ID reported with its
fill (``i_fill_done_buf``) and names it as ``buf_id`` of its fill command. The command also carries
the tracker, the reader count and list, and ``err``. A failed fill is answered through the same
command with ``err`` set. When the tracker has a way, we then send ``OP_FILL_ERR`` (class
``CLS_IN``, with the line, way, partition and tracker) on ``o_in_*`` and close the tracker at its
commit. ``awl_data`` reports a close for a failed fill when it accepts the command, and that report
is ignored here.

Assertions
==========

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - ``p_one_tracker_per_line``, ``p_one_entry_per_line``
     - an allocation never finds an open tracker (busy entry) of its line
   * - ``p_one_tracker_per_way``
     - no two open trackers hold one set and way
   * - ``p_no_read_behind_write``
     - no AR is presented for a line that has a write-back entry
   * - ``p_merge_limit``
     - a merge targets an open, unsealed tracker with fewer than four readers
   * - ``p_forward_count_positive``, ``p_forward_count_range``
     - the forward count never goes below zero or past its range
   * - ``p_b_after_aw``
     - no B for an entry that has not sent AW
   * - ``p_no_free_on_forward``
     - no entry is freed in the cycle a forward to it commits
   * - ``p_forward_legal``
     - a forward targets a busy full-line entry of its line
   * - ``p_alloc_free``, ``p_alloc_way_legal``, ``p_alloc_or_merge``
     - allocations take free trackers and entries and legal ways
   * - ``p_fill_expected``, ``p_close_expected``, ``p_invalidate_expected``,
       ``p_ready_expected``
     - fill done, close, ``OP_FILL_ERR`` commit and data ready arrive only in the matching state
   * - ``p_invalidate_matches``
     - an ``OP_FILL_ERR`` commit carries the line and way of its tracker
   * - ``p_aw_queued``, ``p_queue_room``
     - AW is presented only for a queued entry, and the AW queue never overflows
   * - ``p_pick_requested``, ``p_valid_matches`` (``awl_mshr_pick``)
     - a pick names a requester, and there is a pick whenever there is a request
   * - ``p_fill_buffer_kept``
     - a fill command names the fill buffer that was reported with its tracker's fill
   * - ``p_payload_read_not_written``
     - no fill command reads the payload row written in the same cycle
   * - ``p_new_from_free``
     - a tracker with its ``new_r`` bit set has ``state_r`` at ``TRK_FREE``
   * - ``p_ar_stable``, ``p_fill_stable``, ``p_in_stable``, ``p_aw_stable``
     - requests hold while valid and not ready

Files
=====

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``awl_mshr.sv``
     - the two tables and the AR check across them
   * - ``awl_mshr_pkg.sv``
     - state encodings and the forward count width
   * - ``awl_mshr_trk.sv``
     - trackers, payload RAMs, tracker and held-way search, AR, fill and invalidate registers
   * - ``awl_mshr_wb.sv``
     - write-back entries, entry search, AW queue
   * - ``awl_mshr_pick.sv``
     - two-level round-robin pick

Size
====

At 256 sets ``awl_mshr_trk`` was most of the unit, and most of it was not the search. Plain Yosys
runs of variants of it (``synth -flatten`` to generic gates at ``SETS=256``, outside the make
targets) gave 68,031 cells for the unit as it was, 55,776 with the reader lists left out, and
35,463 with the payload RAM. We put most of the remaining difference down to the reads by tracker
index, four 64-to-1 reads of the line address (AR, fill command, invalidate, read error report)
and one of the fill fields, which together were larger than the line compare of the search.

.. list-table::
   :header-rows: 1

   * - RTL
     - ``awl_mshr`` cells
     - ``awl_mshr`` flops
     - ``awl_mshr_trk`` cells
     - ``awl_mshr_trk`` flops
   * - reader lists and fill fields in flops
     - 81,482
     - not recorded
     - 72,190
     - 8,705
   * - one payload RAM of 114 bits
     - 46,229
     - 6,084
     - 40,158
     - 5,125
   * - two payload RAMs and the allocation flags of section "Trackers"
     - 46,009
     - 6,149 (64 flags and ``new_wait_r`` added)
     - not measured
     - not measured
   * - field load by allocation (section "Commit field loads"), current
     - 46,455
     - 6,149
     - not measured
     - not measured

The figures are from ``make pnr-synth-awl_mshr`` and ``make pnr-synth-awl_mshr_trk`` at 256 sets
(ASAP7, flat, before placement). The two ``fakeregfile_64x64`` macros of the payload RAMs are
counted as two cells. A layout of ``awl_mshr`` was started and stopped in the first pass of
detailed routing, and none has finished (synthesis note, section "Unit layouts").

Commit timing
=============

In the full slice the commit record is late, because the tag pipeline turns a merge or forward
into a return at P4 after a 64-to-1 read of ``o_trk_sealed`` and ``o_trk_free``. With the
allocation decoded into the next-state logic, ``make synth`` failed in the tracker state, and the
worst path spent about 1,730 ps inside this unit after the record was ready. About 1,000 ps of
that was one gate (``trk_alloc`` qualified by ``valid`` and ``ret``) driving the 58 write mask
pins of the payload fields and the allocation decode, which synthesis did not buffer.

We measured the unit with ``make pnr-synth-awl_mshr BUILD_DIR=build`` followed by the flow's
``run`` target with ``scripts/synth_timing.tcl`` (as the ``synth`` target does), at the WC corner
with an ideal clock. In this run the commit record arrives at a port with the 600 ps input delay
of ``syn/constraint.sdc``, so what counts is the part of the path inside the unit.

.. list-table::
   :header-rows: 1

   * - Unit synthesis at 256 sets
     - Before
     - After
   * - WNS, ps
     - -292
     - 0 (worst slack 548)
   * - TNS, ps
     - -691,428
     - 0
   * - Failing endpoints
     - 4,550
     - 0
   * - Worst path
     - ``i_commit`` to ``state_r``, 1,767 ps in the unit, 66 loads on one net
     - ``i_commit`` to the reader write mask, 885 ps in the unit
   * - Worst path from ``i_commit`` to ``state_r``, ``new_r`` or ``count_r``
     - slack -292
     - slack 794, 681 ps in the unit

Taking the record's arrival in the full slice as 776 ps, where the last failing full-size
``make synth`` had it, in place of 600 ps, the paths from the record keep about 370 ps of slack.
That estimate assumes the unit's part of the path is the same in the full slice. The seventh
full-size ``make synth``, the first on this RTL, gave the unit +162 ps on its worst path (to the
write mask of the reader RAM), and the ninth, on the RTL of this release, +239 ps (synthesis
note, section "Full-size timing").

Commit field loads
==================

Each tracker keeps the commit fields that it needs in flops: line (42 bits), set (8 at 256 sets,
11 at 2,048), way, way flag, partition and write-back reference, 64 flops at 256 sets and 67 at
2,048. At first every free tracker loaded them from the commit record in every cycle, with the
free state as the only enable. That enable is early, but the load follows the commit bus in every
free tracker, up to 4,096 flops at 256 sets whenever the bus changes. The load is now enabled by
the tracker's bit of ``hit_alloc`` (``valid``, ``ret``, ``trk_alloc`` and the decode of ``trk``)
and its free state, so at most one tracker loads per cycle, and only on an allocation.

We weighed three ways to qualify the load:

- ``valid`` alone. Every free tracker still loads on every commit, and the late ``valid`` reaches
  every field flop through 64 enables.
- The tracker that the free-list pick can allocate next. The pick is made at P3 in the tag
  pipeline (``awl_tagpipe_resv``) and reaches this unit as ``trk`` of the commit, so decoding
  ``trk`` is the exact form of it, and a copy of the pick here would add logic without saving
  more.
- ``hit_alloc``, which was chosen. It is the decode that already sets ``new_r``, each of its bits
  drives one tracker's field flops, and no enable passes through the next-state logic.

The table compares the RTL before and after the change. The timing is from
``make pnr-synth-awl_mshr BUILD_DIR=build`` followed by the flow's ``run`` target with
``scripts/synth_timing.tcl``, as in section "Commit timing". The paths into the field flops were
reported in the same database with ``find_timing_paths -to`` on the ``line_r``, ``set_r``,
``way_r``, ``has_way_r``, ``pid_r`` and ``wait_r`` flops of ``u_trk``.

.. list-table::
   :header-rows: 1

   * - Unit synthesis at 256 sets
     - Free trackers load
     - Allocated tracker loads
   * - Worst slack, ps
     - 548
     - 544
   * - Worst path
     - ``i_commit`` to the reader write mask, 885 ps in the unit
     - the same, 889 ps in the unit
   * - Worst path into the field flops
     - not reported (enable from registers)
     - slack 995, 469 ps in the unit
   * - Cells
     - 46,009
     - 46,455
   * - Flops
     - 6,149
     - 6,149

The field enable is buffered by synthesis and is not the worst path, and the worst path is the
same as before. With the record arriving at 776 ps in the full slice, as estimated in section
"Commit timing", the unit would keep about 370 ps. Synthesis gives 446 more cells, which we
did not break down further.

The unit testbench counts, in every cycle of its two random tests, the field flops whose enable is
set and the field flops that change at the clock edge. It reads ``fields_load`` and the field
registers of ``u_trk`` through the hierarchy. The figures below are averages per cycle from
``dv/unit/mshr/run.sh`` at seed 1 with ``COVERAGE=0``, in configurations ``pnr_macro`` (256 sets,
4,096 field flops) and ``full`` (2,048 sets, 4,288 field flops).

.. list-table::
   :header-rows: 1

   * - Test and configuration
     - Enabled, before
     - Enabled, after
     - Toggled, before
     - Toggled, after
   * - ``random_light``, ``pnr_macro``
     - 3,506.2
     - 21.4
     - 1,452.08
     - 4.13
   * - ``random_crowd``, ``pnr_macro``
     - 1,543.6
     - 16.7
     - 457.15
     - 2.98
   * - ``random_light``, ``full``
     - 3,670.5
     - 22.4
     - 1,512.67
     - 4.15
   * - ``random_crowd``, ``full``
     - 1,615.9
     - 17.5
     - 469.64
     - 2.98

The testbench puts random fields on commits that are not valid or are returned, while the tag
pipeline drives an idle record as zero. The toggle counts before the change are therefore higher
than the tag pipeline would cause. The enabled counts do not depend on this. In ``random_crowd``
most trackers are busy for half the test, so fewer of them loaded before the change.

The fields of a tracker that has not been allocated since reset now keep their power-up values,
where before they followed the commit record from the first cycle of reset. No reader uses them:
the searches are qualified by the open state, and AR, the invalidate and the read error report
register their reads only for an open tracker. We simulated the netlist of
``make pnr-synth-awl_mshr`` once in Icarus with the platform's cell models, started from X, with a
search in every cycle and one allocation after reset. Every control output of ``awl_mshr`` was
known after reset. That harness is not part of the repository. ``make netlist-check``, which
starts the whole slice from X, later passed on this RTL (synthesis note, "Netlist checks").

Unit testbench
==============

``dv/unit/mshr/run.sh`` builds ``awl_mshr_tb`` with Verilator in four configurations and runs seven
tests on a fixed seed. The testbench plays the tag pipeline, ``awl_axi`` and ``awl_data`` from a
behavioural model of the trackers and entries. It checks every registered output in every cycle, the
search results, every presented request and every fill command field, and it drains all work at the
end of each test. Commits that are returned or not valid carry random fields, which the unit must
ignore. Every fill report carries a random fill buffer, as does the idle fill report port, and the
fill command must name the buffer reported for its tracker. The random tests also print the field
flop counts of section "Commit field loads".

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``merge_four``
     - four readers in one tracker, search says not mergeable, fill lists them in order
   * - ``wait_partial``
     - a read miss behind a write-around sends no AR until the B, also when allocated in the
       cycle that the B frees the entry
   * - ``forward_hold``
     - an entry outlives its B until two forwards are read (DR-4), and a B in the cycle of a
       forward commit
   * - ``fill_error``
     - failed fills with and without a way, invalidate held back by ``i_in_ready``, B error
   * - ``random_light``
     - 5,000 cycles of mixed traffic with 5% read and write errors
   * - ``random_crowd``
     - 8,000 cycles with memory held off until every tracker and entry is busy, then released
   * - ``reset_mid``
     - reset after 500 cycles of traffic, then an allocation in the first cycle after it

The same script builds ``awl_mshr_pick_tb`` for 64 and 20 requesters (configurations ``pick``
and ``pick_odd``). It drives random requests and advances into ``awl_mshr_pick`` and checks every
pick against a model of the two-level order. In its two tests with waiting requests a request
stays until it is picked, and the testbench fails when one is passed over more than
``8 * ceil(N / 8)`` times. The longest wait seen was 63 picks at 64 requesters and 23 at 20,
one below the bound.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``random_requests``
     - 20,000 cycles, each requester asserted in 30% of cycles, advance in 60%
   * - ``sparse_requests``
     - as above with 3% requests and 80% advances
   * - ``waiting_requests``
     - requests held until picked, 2% new requests per idle requester and cycle, advance in 70%
   * - ``crowded_requests``
     - requests held until picked, 20% new requests, advance in 30%

Results of ``dv/unit/mshr/run.sh`` (seed 1, ``COVERAGE=0``) on the RTL with the field load of
section "Commit field loads":

.. list-table::
   :header-rows: 1

   * - Configuration
     - Size (sets, ways, trackers, entries)
     - Result
   * - ``full``
     - 2048, 16, 64, 16
     - 7 passed, 0 failed
   * - ``odd``
     - 256, 8, 20, 6
     - 7 passed, 0 failed
   * - ``formal``
     - 4, 4, 4, 4
     - 7 passed, 0 failed
   * - ``pnr_macro``
     - 256, 16, 64, 16, synthesis wrapper on the macro models
     - 7 passed, 0 failed
   * - ``pick``
     - 64 requesters
     - 4 passed, 0 failed
   * - ``pick_odd``
     - 20 requesters
     - 4 passed, 0 failed

The tracker testbench reads the fill command at the unit port, so it checks the payload RAMs'
output hold and masked writes through every fill. ``pnr_macro`` builds it at the layout size with
the synthesis copy of ``awl_ram_2p`` on the ``fakeregfile`` models, so each payload RAM runs on
one ``fakeregfile_64x64`` model there. The other sizes use the behavioural wrapper. Seeds 2 to 9
were run only before the payload RAM. The unit's synthesis figures are in sections "Size",
"Commit timing" and "Commit field loads" above.

With the fill buffer kept per tracker, the six configurations of ``dv/unit/mshr/run.sh`` passed
(seed 1, ``COVERAGE=0``), as did ``make lint``, the formal tasks ``trk`` (k-induction, 75 s) and
``trk_cover`` (53 s), run two at a time, and ``smoke_paths`` at the small and full sizes. The
``awl_axi`` of those ``smoke_paths`` runs still read with ``ARID = trk mod 16``, so at the top level
the reported buffer always equalled the tracker number. On a copy of the RTL whose fill command
named buffer ``trk mod 16``, the four ``awl_mshr_tb`` configurations failed. ``p_fill_buffer_kept``
stopped every run, and with that assertion removed the fill command check of the testbench failed
six of the seven tests, all but ``forward_hold``, which sends no fill. The mutant rows ``M07`` and
``M10`` point at their new lines and were not run again, since their text is unchanged. The other
top-level tests, ``make elab``, the ``wb`` and ``progress`` tasks and ``make synth`` were not run on
that tree. On the merged slice, where ``awl_axi`` gives read IDs in rotation, every test of the list
at the small and ``one_credit`` sizes passed, with the full-size runs that the memory port notes
name, ``make formal`` gave every task its expected result, and the twelfth ``make synth`` met
timing (synthesis note).

On the RTL with the field load of section "Commit field loads", ``make lint`` and ``make elab``
passed, the formal
tasks ``trk`` and ``trk_cover`` passed (``make formal FORMAL_TASKS="trk trk_cover"``), and 21
top-level runs at the small size passed with ``COVERAGE=0``: ``smoke_paths``, ``random_traffic``
seeds 1 to 4, ``reset_mid_traffic`` seeds 1 and 2, ``trk_commit_load``, and every ``cex_*`` and
``review_*`` test. The full-size top-level runs, the corner and performance tests, the ``wb`` and
``progress`` tasks, ``make netlist-check`` and the full-size ``make synth`` were not run on it at
first. ``make netlist-check`` and the ninth full-size ``make synth`` later ran on the RTL with this
change and passed (synthesis note). The two mutant rows of ``awl_mshr_trk.sv`` that moved
(``M07`` and ``M10``) point at their new lines, and since their text is unchanged they were not
run again then. The last ``.ci/run``, on the RTL of this release, ran every test of the list,
``make mutants`` and ``make formal``, and passed (top-level test plan, section "Run time").

The paragraphs below are from earlier RTL. With the allocation flags and the two payload RAMs,
``make lint`` and ``make elab`` passed, the formal tasks ``trk``, ``trk_cover``, ``wb`` and
``wb_cover`` passed, and 25 top-level runs passed with ``COVERAGE=0`` (``smoke_paths`` at both
sizes, ``random_traffic`` seeds 1 to 4, ``reset_mid_traffic`` at both sizes, every ``cex_*`` and
``review_*`` test, ``corner_wb_read_race``, ``corner_read_wb_buffer`` and ``axi_errors``).

With the single payload RAM, the top-level tests that exercise the trackers passed at seed 1 with
``COVERAGE=0`` (``dv/run_tests.sh smoke_paths random_traffic corner_wb_read_race
corner_read_wb_buffer corner_fill_interleave axi_errors reset_mid_traffic cex_late_forward
perf_read_hits perf_stream_miss perf_isolation``, 17 runs). The performance tests measured the
same rates as before: 0.500 lines per cycle in ``perf_read_hits``, 0.444 in ``perf_stream_miss``
and a ratio of 1.0000 in ``perf_isolation`` (targets 0.45, 0.40 and 0.95). The other top-level tests were not run on this RTL. The formal tasks that bind to
``awl_mshr_trk`` passed on it (``make formal FORMAL_TASKS="trk trk_cover"``, a k-induction proof
and the cover trace).
