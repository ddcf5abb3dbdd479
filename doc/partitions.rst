=========================
Partition and stash notes
=========================

``awl_part`` holds the partition table and the occupancy counters, and ``awl_stash`` decides
whether a stash may allocate and queues prefetch hints. The way mask and quota rules themselves,
and the victim choice, live in ``awl_tagpipe``. What software and the ports see is in the slice
interface document, sections "Partitions" and "Stashes".

Partition table
===============

The table has 32 entries of ``part_entry_t`` held in flops and reset to ``PART_ENTRY_RESET`` (mode
off, all ways, allocate, minimum 0, maximum 65535). A table write from ``awl_cfg`` replaces a whole
entry in one cycle. Two combinational read ports are provided:

.. list-table::
   :header-rows: 1

   * - Port
     - User
   * - ``i_pid``, ``o_entry``
     - tag pipeline P0, which registers its own snapshot
   * - ``i_rd_idx``, ``o_rd_entry``, ``o_rd_occ``
     - APB reads of the live entry and the counter

The mode field is stored as written. A mode of 3 is left for the tag pipeline to treat as quota.
The way mask is also stored whole, all 16 bits, and the tag pipeline drops the bits at or above
``WAYS`` when it registers its snapshot.

Occupancy
=========

There are 32 counters of 16 bits. They change on a commit with ``valid`` set and ``ret`` clear:

- ``occ_inc`` adds one to ``op.pid``;
- ``occ_dec`` subtracts one from ``occ_dec_pid``;
- both in one commit for the same partition leave it unchanged.

One incrementer and one decrementer are shared by all counters, because a commit moves at most one
line in and one out. A decrement of a counter that is already zero is dropped and flagged by an
assertion. We chose this over wrapping because a wrapped counter would hold its partition over
quota until the next reset, for example after a tag parity error that corrupted an owner field.

The three flag vectors are registered from the counters and the live entries:

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when
   * - ``o_over_max[p]``
     - occupancy > maximum
   * - ``o_at_max[p]``
     - occupancy >= maximum
   * - ``o_above_min[p]``
     - occupancy > minimum

Every flag is one cycle behind the counter, which is itself one cycle behind the commit. A table
write reaches the flags with the same one-cycle delay. Each flag is a 16-bit compare between two
flops, so none of them is timing critical. The reset flags are zero, which matches an empty
counter and the reset entry.

Stash quota
===========

``o_q_over_quota`` is ``i_part_at_max[i_q_pid]``, without a register. The tag pipeline asks in P2
for every stash and writes a full-line stash miss through to memory when the answer is set,
whatever the partition's enforcement mode.

Hint queue
==========

A hint is recorded when a commit has ``valid`` set, ``ret`` clear, class ``CLS_ST``, ``op.hint``
and ``llc_written``. The core and line wait in a pending register of the commit's ST slot (16
slots) until ``awl_data`` releases that slot, which happens once the stash data is in the bank.
The release cycle only copies the hint into a stage register (``stage_r``). In the next cycle the
hint is applied to the queue as it stood in the release cycle:

#. If an equal hint (same line and core) was queued, the new one is merged and nothing is added.
#. Otherwise, if 32 hints were queued, it is dropped and ``o_hint_drop`` pulses one cycle later.
#. Otherwise it is appended, and it can be sent from the following cycle.

A release of an ST slot with no pending hint (write-through, partial miss or stash mode without
hints) does nothing.

The queue is 32 flop entries with entry 0 at the head, so ``o_hint_core`` and ``o_hint_line`` come
straight from flops. A pop shifts the entries down by one. All valid entries are compared with the
staged hint in parallel. Two cases at the edges of the queue are decided as follows:

- a hint equal to the head that left in its release cycle is merged into it and not queued;
- a hint that found 32 entries in its release cycle is dropped even if the head left in that cycle.

The stage keeps the line match off the ``i_slot_release_slot`` port. With the 600 ps input budget
of a unit laid out alone, the slot decode, the 32 compares and the tail write did not fit in one
cycle. The queue of the release cycle is rebuilt from flops in the stage cycle. It holds the
entries now queued plus the head that left in the release cycle, which is kept in ``popped_r``,
and its count is ``count_r`` plus one when the head left. A decision in the stage cycle is
therefore the one a decision in the release cycle would give, and only the hint itself comes one
cycle later. A hint released one cycle earlier has been appended by then, so equal hints from
consecutive releases are merged. The slot is free again in the cycle after its release, because
the stage holds its own copy of the hint. A reset clears the stage and drops the hint in it.

The hint channel has no path back into the pipeline or the slot releases, so a stalled hint
receiver only fills the queue and causes drops.

Assertions
==========

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - ``p_no_underflow``, ``p_no_overflow``
     - no counter below zero or above ``SETS * WAYS``
   * - ``p_total_bounded``
     - the sum of the counters is at most ``SETS * WAYS``
   * - ``p_pending_not_overwritten``
     - a hint is never recorded into a slot that holds a pending one
   * - ``p_release_after_record``
     - a slot is not released in the cycle its hint is recorded
   * - ``p_count_bounded``, ``p_queue_unique``
     - at most 32 hints queued, counting a head that left in the cycle before, and no two equal
   * - ``p_popped_unique``
     - a head that left in the cycle before is not still queued
   * - ``p_merge_one_entry``
     - a staged hint matches at most one entry or the head that left
   * - ``p_stage_load``, ``p_stage_idle``
     - the stage holds the hint of a release in the next cycle, and is empty otherwise
   * - ``p_hint_stable``
     - the hint is held while valid and not ready

What was run
============

Both units were linted alone with Verilator ``-Wall`` and slang, and read by Yosys with no latch
and no failed ``check``. A throwaway testbench ran 30,000 cycles of random commits, table writes,
slot releases and hint backpressure against a behavioural model of the counters, the one-cycle
flags, the quota answer and the hint queue, with every assertion enabled. It saw merges and drops,
and no mismatch. That testbench is not in the repository, so these runs cannot be repeated from
it. The hint stage was not part of those runs.

Neither unit has a testbench of its own. The register unit testbench (register map, section "Unit
testbench") builds ``awl_part`` behind ``awl_cfg`` and checks table commits and occupancy reads.
These tests of ``dv/tests/list.txt`` drive both units through the slice, with their assertions
on. At every quiescent point the checker compares the occupancy of each partition, counted from
the commit record, with its valid lines in the tag rows, and an ``OCC`` register read while the
slice is quiet with the same count.

.. list-table::
   :header-rows: 1

   * - Test
     - What reaches ``awl_part`` and ``awl_stash``
   * - ``part_mode_changes`` (seeds 1 and 2)
     - enforcement mode, way mask, quota, allocation policy and stash mode changed under traffic,
       with every ``OCC`` register compared with the model at quiescent points
   * - ``part_commit_atomic``
     - way mask and allocation policy committed together many times under misses of the
       partition
   * - ``victim_quota`` (small and full size), ``victim_tiers_traffic`` (seeds 1 and 2)
     - the over-maximum, at-maximum and above-minimum flags in victim choice, directed and under
       traffic
   * - ``corner_mask_shrink``
     - a way mask shrunk while dirty lines in the removed ways are hit
   * - ``perf_isolation``
     - two partitions with way masks, one streaming misses
   * - ``stash_modes``
     - stashes in each stash mode, write-through over the maximum, hint merging and drops on a
       full queue
   * - ``stash_quota_hints``
     - full-line stash misses at and over the maximum in way-mask and quota modes, reads sent as
       hints arrive, and the hint channel held
   * - ``stash_hit_hints``
     - partial stash hits in every stash mode, stashes without a hint, and stash mode 3
   * - ``hint_queue_edge``
     - a full hint queue with its head leaving in the release cycle of a new hint, equal and
       distinct
   * - ``corner_stash_evict``
     - a stash to a line whose dirty eviction is in flight
   * - ``random_traffic`` (seeds 1 to 4), ``random_traffic_full`` (seeds 5 and 6)
     - partition, enforcement, allocation and stash modes changed under random traffic with
       stashes and backpressure
