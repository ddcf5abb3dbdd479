=============================
Reference model and checker
=============================

The checker (``awl_checker``, instance ``u_chk`` of the testbench) watches every port of the slice
and the commit record, and drives a transaction-level reference model (``awl_ref_model``) with
what it sees. We wrote both from the awl slice interface specification and the register map,
without reading the RTL. Every expected value comes from the model. Where the slice and the
specification disagree, the checker reports it against the specification.

The checker runs in every top-level test from the first cycle. It counts errors by check, prints
the first 20 of each kind with the line, the expected value and the seen value, and prints a
summary from ``final_check()``.

What the model tracks
=====================

.. list-table::
   :header-rows: 1

   * - State
     - Updated from
     - Used for
   * - value of every touched line in slice order
     - write data, applied at the write's commit
     - read data, write-back data, memory image
   * - memory image
     - matched AXI write bursts
     - ``check_memory()``
   * - contents of every set and way (line, dirty, owner)
     - allocations, hits, maintenance and fill errors in the commit record
     - victims, expected write-backs, tag rows
   * - occupancy of each partition
     - ``occ_inc`` and ``occ_dec`` of the commit record
     - quiescent check, ``OCC`` reads, quota bound
   * - live partition table, and the entry before the last commit
     - APB writes to the staging registers and ``PART_COMMIT``
     - way mask, no-allocate and quota rules
   * - ``CTRL`` (misroute enable, stash mode) and the maintenance range
     - APB writes
     - misroute decisions, stash rules, hints, maintenance matches
   * - write-data slots held by committed writes (checker)
     - the slot of each write commit, and ``o_slot_release`` of ``awl_data``
     - credit returns
   * - trackers and their readers
     - ``trk_alloc`` and ``trk_merge``
     - AR matching, RRESP errors
   * - the next read ID and the reads open per ID
     - AR handshakes and last R beats, cleared by reset
     - read ID check
   * - write-back entries
     - ``wb_alloc``, then AW, W and B on the AXI port
     - exactly-once write-backs

Only APB accesses that complete without ``PSLVERR`` change the model.

A line gets its first value from the memory model (``u_mem.peek_line``) when the model first
touches it, or from the test through ``u_chk.init_line()``. After a reset the model forgets every
line and reads them again, because the reset drops dirty data.

A write can commit before its data beats arrive. The model therefore keeps, per line, the work of
each commit in commit order (writes, read snapshots, write-back snapshots) and advances the queue
when the data arrives. A read is compared with the line value at its commit, whatever the order of
responses. A response that comes before the data of an earlier committed write is an error.

Checks
======

Each check prints its name as given in the first column. The rule column names the section of the
awl slice interface specification, unless the register map is named.

.. list-table::
   :header-rows: 1

   * - Check
     - What is compared
     - Rule
   * - read data
     - every read response with the model's line value at the read's commit, status OK. ERR with
       zero data for misrouted and illegal reads and for readers of a fill with an RRESP error.
       POISON only for lines exposed to an injected double-bit error, and then word 0 is not
       compared.
     - Reads, Ordering, Errors
   * - read after completion
     - without the commit record: in every byte of a write whose completion came before the read
       was accepted, the read returns that write's data or the data of a write that may be ordered
       after it. A write is ordered before the completed one when it completed before that one was
       accepted, or when it is an older request of the same class.
     - Writes, Ordering
   * - ordering
     - a request commits only when no older request of its class to its line is uncommitted.
       Responses and completions come after the commit.
     - Ordering
   * - commit record
     - every commit belongs to an accepted request in flight (class, source, tag) and carries its
       line, partition and operation. At most one commit per request. A returned operation has a
       reason. Every read commit has an outcome, and every write commit owes a completion.
     - Commit record
   * - write data
     - at quiescent points no committed write still waits for its data beats
     - Writes
   * - misroute
     - misrouted and illegal requests never commit
     - Errors
   * - completion
     - exactly one completion per write, OK when committed, ERR when misrouted or illegal
     - Writes, Errors
   * - response, response beats
     - exactly one response per read, two beats, beat 0 first, valid held between them, the same
       source, tag and status on both
     - Reads
   * - write-back
     - every ``wb_alloc`` gives exactly one AXI write of ``wb_line`` with the model's data and
       strobes. Victim and clean: the line value at the commit, every strobe. Write-through: the
       write's data. Write-around: the write's bytes with its enables as strobes. Every dirty
       victim and every matching dirty line of a maintenance operation has a write-back entry. No
       AXI write without an entry, no second entry or burst for a line in flight, no AR and no
       write commit while an entry for the line awaits its B, forwarding only from a full-line
       entry before its B, and a B within the progress bound.
     - Memory port, Where requests meet, Maintenance
   * - cache contents
     - hits, evictions and dropped owners agree with the model's view of the set. A line is never
       valid in two ways, and a cached line is never missed.
     - Commit record, Where requests meet
   * - tracker
     - merges go to an open tracker of the same line, at most four readers. One AR per allocated
       tracker.
     - Where requests meet, Memory port
   * - read ID
     - the n-th AR after a reset (n from 0) has ``ARID`` n mod ``min(TRACKERS, 16)``. No ID has
       more than ``ceil(TRACKERS / min(TRACKERS, 16))`` reads from the handshake of its AR to that
       of its last R beat. A read still counts in the cycle of its last beat, so an AR of its ID in
       that cycle is counted with it. After a wrong ID the rotation is followed on from the ID
       seen, so every break counts once.
     - Memory port
   * - fill error
     - exactly one ``OP_FILL_ERR`` for every failed fill that had a way, and none otherwise
     - Errors
   * - way mask
     - every allocation lies inside the live way mask in modes way mask and quota. No allocation
       for a no-allocate partition (stashes excepted). A read miss, or a full-line write or stash
       miss, that commits without a way must have a reason the specification gives: a no-allocate
       partition (not for a stash), an empty mask in modes way mask and quota, a quota requester at
       its maximum with no own line in the mask's ways of the set, or for a stash, stash mode off or
       a partition at or over its maximum. Otherwise it must allocate, in every mode (see Misses
       without allocation).
     - Partitions, Stashes
   * - quota
     - in quota mode an allocation that adds a line leaves the partition at most 6 lines over its
       maximum. No stash allocates at or over the maximum plus that margin.
     - Table updates and occupancy, Stashes
   * - stash
     - no stash allocates while the stash mode is off
     - Stashes
   * - hint
     - every hint matches a committed stash of the same line and core that asked for a hint, was
       written into the cache and committed in mode LLC plus hint. There is never more than one
       hint per such stash.
     - Stashes
   * - hint queue
     - every hint sent is the head of a model of the 32-entry queue, which takes each hint 0 to 3
       cycles after the release of its stash's ST slot and merges, drops or appends it before the
       head of that cycle leaves. ``HINT_DROP_COUNT`` reads, and an empty queue at quiescent
       points (see Timing windows)
     - Stashes
   * - victim
     - every allocation takes a way of the lowest victim tier among the candidates, and a quota
       requester at its maximum one of its own lines (test plan, section "Victim tiers under
       traffic")
     - Victim choice
   * - credit return
     - a read's credit comes back only after the read has committed or been answered. A write's or
       stash's credit comes back only after its completion has been taken and its data has left
       the ingress buffer, that is, after ``awl_data`` has released the slot named in its commit
       record. A misrouted or illegal write never takes a slot, so its completion alone makes its
       credit due.
     - Credits
   * - slot release
     - every release names the slot of a committed write whose data has not been taken, no write
       commits with a slot that still holds the data of another, and every slot has been released
       at quiescent points and at the end of the test
     - Data banks
   * - occupancy
     - at quiescent points, the counters from the commit record equal the valid lines per owner in
       the tag rows. ``OCC`` reads are compared with the model when no request is in flight and
       nothing committed for 32 cycles.
     - Table updates and occupancy
   * - tag row
     - each way's parity bits, and its valid bit, tag, dirty bit and owner, against the model
     - Tag row format
   * - memory image
     - after a clean, every line that is not dirty in the cache and not in flight holds its latest
       value in memory, and the memory holds the model's memory image
     - Memory port, Maintenance
   * - credits
     - the credits a requester holds never exceed the configured count, request ready is high from
       the first credit on, and every credit is back at quiescent points
     - Credits
   * - reset
     - in every cycle with ``i_rst_n`` low, the first one included, every ready, valid and credit
       output and ``o_apb_pready`` are low. ``o_axi_bready`` and ``o_axi_rready`` are also low in
       the first cycle after reset. During the tag walk every request ready and valid output is
       low, no credit is returned, and nothing starts before ``SETS / 4`` cycles after reset
     - Reset
   * - axi
     - fixed burst fields, VALID and payload held until READY on AW, W and AR, the two W beats
       contiguous, WLAST and RLAST on beat 1, BREADY high from the second cycle after reset.
       RREADY is high in the second cycle after reset and falls only in the cycle after an R beat
       was taken
     - AXI4 master, Memory port
   * - partition table
     - ``PART_LIVE_*`` reads against the model's live table
     - Register map
   * - apb
     - a write with strobes other than ``4'b1111`` gets ``PSLVERR``
     - Register map
   * - progress
     - every request is answered within 20,000 cycles (``+CHK_BOUND=<cycles>``), and none is in
       flight at a quiescent point
     - Reads, Writes
   * - stimulus
     - the testbench sends requests only with a credit, reuses no tag in flight, and frames write
       data in two beats after its request
     - Credits, Writes
   * - maintenance bound
     - no read of ``MAINT_STATUS`` shows ``BUSY`` later than the completion bound after the
       command's start write, and a command not seen complete by the end of the test has not
       passed the bound (see below)
     - register map, Maintenance

Timing windows
==============

The checker sees the ports and the commit, but not the pipeline stage at which an operation read
its inputs. It accepts either outcome for a few cycles after a change, as follows.

.. list-table::
   :header-rows: 1

   * - Window
     - Cycles
     - Reason
   * - after a table commit, the whole old or the whole new entry
     - 8
     - the entry reaches the snapshot register one or two cycles after the APB access, and an
       operation commits four cycles after its snapshot. An allocation that follows the mask of
       one entry and the policy or quota of the other is an error, because every operation takes
       one snapshot of its entry (Table updates and occupancy)
   * - after a ``CTRL`` write, old or new misroute enable and stash mode
     - 8
     - as for the table
   * - B before a commit that still forwards from the entry
     - 4
     - the write-back search is made in P1, three cycles before the commit
   * - B before a write commit to the same line
     - 2
     - the entry is freed at the earliest one cycle after its B, and is searched three cycles
       before the commit
   * - quota margin
     - 6 lines
     - the bound stated by the specification
   * - from the release of an ST slot to the hint queue's decision
     - 0 to 3
     - the specification places the decision only after the stash's data is in the bank. The model
       runs one queue for each delay, the same delay for every hint, rules out a delay when the
       hints sent, a quiet read of ``HINT_DROP_COUNT`` or a quiescent point contradict its queue,
       and fails only when none is left

Misses without allocation
=========================

The model judges every read miss that allocates a tracker without a way, and every full-line write
or stash miss that is written through, against the reasons listed under the way mask check. It
uses the live table entry and the set as the model holds it at the commit, with two allowances:

- A requester counts as at its maximum when its occupancy was at or over the maximum at the start
  of any of the last 8 cycles, because the at-maximum flag is registered from the counters.
- A quota requester at its maximum whose own lines in the mask's ways may all be held by open
  trackers (installed or seen busy within the last 8 cycles) is not judged. The specification has
  such a request sleep until a tracker of the set closes and choose again, and the model does not
  know exactly when a way stops being held.

A miss within 8 cycles of a table commit of its partition, and a quota case in a set with a tag
parity error, are skipped and counted as skipped. The summary prints the misses checked by reason
and by the requester's mode.

Maintenance bound
=================

The register map derives the completion bound of a maintenance command. The checker computes it
while each command runs, from what it sees at the ports and in the commit record:

- ``ceil(N / 4)`` periods of ``P = 7 + ceil(4 / w) x (W - w) + 3`` cycles, with
  ``N = SETS x WAYS``, where ``P`` is the longest period for the values written to ``ARB_WEIGHT``
  while the command runs (a weight of 0 counted as 1);
- for every maintenance operation returned in the commit record, one more period and the longer of
  ``L_R + 20`` and ``L_W + 2 x WB_ENTRIES``;
- one cycle for every class IN operation, and one for every RD, WB or ST commit record whose pick
  came at least 128 cycles after the acceptance or the previous pick of its request, because that
  pick may have been urgent (eligibility and cancelled picks are not visible to the checker, so it
  counts too many rather than too few);
- ``L_W + 2 x WB_ENTRIES`` for the last write-backs;
- ``SETS / 4`` more when the command was written during the tag initialization walk;
- 16 cycles from the ``START`` write to the first operation and from the last B to ``DONE``, for
  which the register map gives no figure.

``L_R`` and ``L_W`` are the longest read and write seen on the AXI port while the command runs,
from the first cycle of ``ARVALID`` (``AWVALID``) to the last R beat (the B), including the age of
every burst still open. A memory that a test holds back therefore lengthens the bound and is never
blamed on the slice. Completion is seen only through ``MAINT_STATUS``, so the check fails on a
read that still shows ``BUSY`` past the bound, and reports the cycles to the first read that shows
completion, less the one cycle by which a read's value precedes its access phase. The largest of
these is printed with the summary.

Read outcomes
=============

For each partition the checker counts the reads it answers as hits or misses, with their latency
from acceptance to the last response beat. A read is a miss when the model saw no tag hit at its
commit, or when an AR of its line was in flight at any time between its acceptance and its
response. Tests clear the counts with ``u_chk.clear_read_counts()`` and read ``read_hits``,
``read_misses`` and ``read_latency``.

Error injection
===============

The model cannot see which bank or row write an injected error hits, so it is lenient around it:

- Double-bit error (``INJECT[1]``). Every line written into a bank while the injection is armed,
  plus lines written in the 64 cycles before and lines of open allocating trackers, may return
  POISON, and word 0 of them is not compared, in responses or in write-backs. The injection is
  disarmed when a read of ``INJECT`` shows the bit clear, so tests should read it back.
- Tag parity error (``INJECT[2]``). Lines in ways written while it is armed are not compared any
  more, and the model's view of those ways follows the commit record.
- BRESP error. The line's value is unknown from then on, because its data was lost.

A full-line write makes a line exact again.

Use in tests
============

.. list-table::
   :header-rows: 1

   * - Task or function
     - Use
   * - ``u_chk.check_quiescent()``
     - when no request is in flight and the slice has been idle for 200 cycles. Reads every tag
       row through the behavioural RAM model, and checks occupancy, tag rows, credits and
       write-backs.
   * - ``u_chk.check_memory()``
     - after a clean of every line, compares memory with the model
   * - ``u_chk.final_check()``
     - at the end of a test. Waits up to 5,000 cycles for requests in flight and prints the
       summary.
   * - ``u_chk.errors()``
     - error count of the checker and the model
   * - ``u_chk.init_line(line, data)``
     - sets a line's value in memory and in the model
   * - ``u_chk.clear_read_counts()``
     - clears the per-partition read outcomes and latencies
   * - ``u_chk.maint_last_bound``
     - the bound in force when the last command was seen complete

``+CHK_TRACE=<line in hex>`` prints every commit and queue step of one line. The checker reads
port values before each rising clock edge, so stimulus must change after the edge.

Not checked
===========

- RRIP order within a victim tier. The tiers themselves are checked at every allocation, as the
  test plan describes (section "Victim tiers under traffic"), and ``victim_quota`` checks the
  order at quiescent points from the ports.
- The interrupt output, logs, event counters and register fields other than those named above.
- The cycle in which a credit is returned, beyond the rule that it comes no earlier than its
  read's commit, or its write's completion and slot release (test plan, section "Credit
  returns"). A credit in the same cycle as that completion or release is accepted.
- Response order between banks.

Status
======

Before the RTL existed, both modules ran against a behavioural stand-in for the slice that never
allocates, and each of three faults put into the stand-in (a corrupted write-back byte, a lost
write burst, a corrupted response bit) was reported. Since then they have run in every top-level
test against the RTL, with the results given in the test plan.
