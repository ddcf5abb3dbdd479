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
     - ``make synth`` cell count. The 256-set slice is 542,478 cells, so ``make pnr`` lays it
       out unit by unit. ``awl_cfg`` and ``awl_axi`` pass, and four units are still over the
       limit.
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
     - The last free tracker or entry is reserved for the oldest such sleeper.
     - test ``cex_reserve``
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
     - test ``cex_single_reservation`` and the tag pipeline unit testbench. The message model
       still has one reservation per pool.
   * - T1
     - ``RREADY`` computed from ``RID`` in the same cycle fails setup by 9 ps between the input and
       output delays of the memory port.
     - timing
     - ``RREADY`` selects a registered accept bit per read ID that is never less strict than the
       accept rule.
     - test ``corner_fill_interleave``, assertions in ``awl_axi``, ``make synth``
