=================
Memory port notes
=================

``awl_axi`` turns the tracker and write-back requests from ``awl_mshr`` into AXI4 bursts, hands
read beats to the fill buffers in ``awl_data``, and reports fills and write responses back. Every
burst is one line of two 256-bit beats. The fixed AXI fields are listed in the slice interface
document, section "AXI4 master".

Read channel
============

AR is driven from a two-register skid buffer (``awl_axi_skid``), so that ``ARVALID``, ``ARID``
and ``ARADDR`` come straight from flops. One AR can be accepted and issued every cycle.

Read IDs are given in rotation. A counter holds the ID of the next AR and steps by one for every AR
taken from ``awl_mshr``, so bursts of one ID are ``min(TRACKERS, 16)`` ARs apart. With a memory
that answers in AR order, the fill buffer of an ID has been freed by its fill command before the
next burst of that ID arrives, and a first beat does not wait in the R stage.

Because several trackers share an ID, we keep a FIFO of tracker numbers per ID. It is pushed with
the whole tracker number when the AR is taken from ``awl_mshr`` and popped when the second beat of
a burst of that ID leaves the R stage. AXI4 returns bursts of one ID in issue order, and beats of
one ID leave the stage in order, so the head of the FIFO names the tracker of the burst that is
leaving. ``o_fill_done_trk`` is read from that head.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - read IDs in use
     - ``min(TRACKERS, 16)``
   * - next read ID
     - 0 out of reset, plus one for every AR taken, wrapping from ``min(TRACKERS, 16) - 1`` to 0
   * - FIFO depth per ID
     - ``ceil(TRACKERS / min(TRACKERS, 16))``, 4 at full size and 1 at the formal size
   * - FIFO entry
     - tracker number, ``TRK_IDX_W`` bits
   * - ``o_ar_ready`` low
     - skid register full, or the FIFO of the next read ID full

The counter and the FIFO counts are registers, so ``o_ar_ready`` does not depend on ``i_ar_trk``
or on any AXI input. While bursts leave the stage in AR order, the FIFO of the next ID is never
full, because the ``TRACKERS - 1`` reads that can be outstanding hold fewer of that ID than the
FIFO depth. A memory that reorders across IDs can fill it. The rotation never skips an ID, so every
later AR then waits until the oldest burst of that ID has left the stage.

R input stage
-------------

R beats of different IDs may interleave. Every beat enters a two-beat input stage, and ``RREADY``
is a flop that is high when the stage held fewer than two beats at the end of the cycle before.
No AXI output depends on an AXI input within a cycle.

In each cycle at most one beat leaves into the R output register, the oldest that can go:

- a second beat can always go
- a first beat of ID ``i`` goes only while the accept bit of ``i`` is set
- a beat never passes an older beat of its own ID, but it can pass a waiting beat of another ID

The arriving beat passes straight through when no held beat can go, so with nothing waiting it
reaches ``awl_data`` one cycle after its handshake, and streaming misses keep ``RREADY`` high.
These rules are the fix for finding DR-5 of the design review.

We keep one bit per ID that says a first beat has left and the second is pending, and a
registered accept bit per ID. The accept bit of ``i`` is set for the next cycle when a burst of
``i`` is half out, or when ``i_fill_buf_busy[i]`` is low and no first beat of ``i`` left in this
cycle or the one before. Those two cycles cover the delay before ``awl_data`` raises the busy
flag, so the accept bit is never less strict than the flag. A first beat can wait one cycle
longer after its buffer frees. The stage reads the accept bits by the ID of a held beat, and by
``RID`` only for the pass-through, which ends in registers.

A full stage always drains. Two held first beats wait only for their fill buffers, and a fill
buffer is freed by its fill command, which never waits for an R beat.

An ``RRESP`` error on the first beat is remembered per ID and combined with the second beat's.
Both beats and the fill report are registered once as they leave the stage:

.. list-table::
   :header-rows: 1

   * - Output
     - Cycle after the beat leaves the stage
   * - ``o_r_valid``, ``o_r_id``, ``o_r_beat``, ``o_r_data``
     - every beat, no backpressure
   * - ``o_fill_done_valid``, ``o_fill_done_trk``, ``o_fill_done_buf``, ``o_fill_done_err``
     - second beat, in the same cycle as its ``o_r_valid``, with ``o_fill_done_buf`` equal to
       ``o_r_id``

Note that the register stage makes the fill buffer see a first beat one cycle late. The next first
beat of the same ID leaves at least two cycles later, so ``i_fill_buf_busy`` must be high from the
cycle after ``awl_data`` has received a first beat until the buffer is free.

Write channel
=============

AW uses the same skid buffer, with ``AWID`` equal to the write-back entry. An entry joins the W
order FIFO when its AW is accepted on the AXI port, so W never runs ahead of AW and W bursts follow
AW order. The order FIFO is ``WB_ENTRIES`` deep.

For the entry at the head of the order FIFO we read beat 0 and then beat 1 from the write-back line
store. Data and strobes arrive one cycle after the read and go into the W output register or, when
W is stalled, into a two-beat buffer behind it. A read is started only when fewer than three beats
are in flight or held, counted from registers alone, so that ``WREADY`` never reaches the line
store read in the same cycle. Three slots are what one beat per cycle needs with this counting.

``WLAST`` is set on beat 1. The strobes are the line store's, so a partial write-around goes out with
its byte enables.

Write responses
===============

``BREADY`` is high in every cycle after the first clock out of reset. Each B is registered and
passed on as ``o_b_valid`` with ``o_b_wb = BID`` and ``o_b_err`` set when ``BRESP`` is not OKAY.

Reset
=====

In reset and in the first cycle after it, ``ARVALID``, ``AWVALID``, ``WVALID``, ``RREADY`` and
``BREADY`` are low, and so are the valid outputs to ``awl_mshr`` and ``awl_data``. Reset empties
the R stage and clears ``RREADY``, which rises in the second cycle. The unit does not gate its
outputs with ``i_rst_n``, because ``awl_top`` gates every handshake output of the slice. The unit
does not see the tag initialization walk. It accepts no request from ``awl_mshr`` before then only
because none is made.

Assertions
==========

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - ``p_quiet_after_reset``
     - no AXI valid or ready, and no valid to ``awl_mshr`` or ``awl_data``, in the cycle after a
       reset cycle
   * - ``p_ar_stable``, ``p_aw_stable``, ``p_w_stable``
     - payload held while valid and not ready
   * - ``p_wlast_second_beat``, ``p_rlast_second_beat``
     - ``WLAST`` and ``RLAST`` on the second beat only, ``RLAST`` checked as the beat leaves
   * - ``p_ar_id_in_use``, ``p_ar_id_hold``, ``p_ar_port_rotation``
     - the next read ID is below ``min(TRACKERS, 16)`` and changes only with an AR taken, and the
       ARs on the port follow the rotation from 0 after reset
   * - ``p_ar_push_id``, ``p_ar_fifo_room``, ``p_ar_fifo_pop``
     - a taken AR pushes the FIFO of the next read ID and no other, never into a full FIFO, and
       no FIFO is popped while empty
   * - ``p_ar_trk_once``, ``p_fill_trk_read``
     - no AR for a tracker whose read is outstanding, and every fill names a tracker with a read
       outstanding
   * - ``p_r_expected``, ``p_r_after_ar``
     - no beat leaves the stage for an ID with an empty tracker FIFO, and none arrives before
       its AR has left
   * - ``p_rready_strict``
     - no first beat leaves into a busy fill buffer
   * - ``p_second_beat_taken``, ``p_second_beat_passes``
     - a held second beat at the head of its ID leaves in the same cycle, and an arriving second
       beat passes an empty stage
   * - ``p_stage_room``, ``p_rready_stage``
     - the stage never overflows, and ``RREADY`` is low only when both slots were full
   * - ``p_stage_hold``
     - a held beat keeps its ID, data and response until it leaves
   * - ``p_aw_once``, ``p_b_expected``
     - one write burst per entry until its B, and no B without one
   * - ``p_aw_entry_legal``
     - ``AWID`` below ``WB_ENTRIES``
   * - ``p_w_slots_match``, ``p_w_skid_room``, ``p_w_order_room``
     - the W slot count equals the beats in flight and held, and no W buffer overflows

What was run
============

Before the R input stage was added, the unit was linted alone with Verilator ``-Wall`` and slang
at the default parameters and with ``TRACKERS`` set to 4 and to 40, and read by Yosys at the
default parameters with no latch and no failed ``check``. A throwaway testbench drove 20,000 cycles
of random AR and AW traffic against a memory that interleaved R beats across IDs, delayed B, and
toggled ``WREADY``, ``AWREADY`` and ``ARREADY``, with every assertion enabled. All fills, write
beats and B responses matched. With ``WREADY`` and ``AWREADY`` held high, W issued one beat in
every cycle that the order FIFO held an entry. That testbench is not in the repository, so these
runs cannot be repeated from it.

The unit has no testbench of its own. These tests of ``dv/tests/list.txt`` drive it through the
slice, with its assertions on:

.. list-table::
   :header-rows: 1

   * - Test
     - What reaches ``awl_axi``
   * - ``random_traffic`` (seeds 1 to 4), ``random_traffic_full`` (seeds 5 and 6)
     - random stalls on AR, AW, W, R and B, read data reordered and interleaved across IDs, read
       and write errors on a few lines, and a phase of slow memory that fills every tracker and
       write-back entry
   * - ``corner_fill_interleave``
     - bursts of all 16 read IDs interleaved with every first beat ahead of the second beats,
       reordered, with R held off at intervals
   * - ``axi_errors``
     - an ``RRESP`` error on a line with three merged readers, and a ``BRESP`` error on a
       write-back
   * - ``corner_read_wb_buffer``
     - W held off while reads of the buffered line wait, then B one cycle after the burst
   * - ``perf_stream_miss``
     - back-to-back AR and R at a fixed read latency of 100 cycles
   * - ``reset_mid_traffic``
     - resets in the middle of random traffic with reads at 10 to 30 cycles of latency, and a
       reset while AR and W wait on a stalled memory
   * - ``corner_r_stage``
     - scripted R orders that fill the stage: back-to-back bursts of one ID while its fill buffer
       is busy, an RRESP error on a first beat between bursts of one ID, and every ID in use
   * - ``axi_comb_paths``
     - every AXI input changed alone between clock edges under random traffic, with no AXI output
       allowed to move

With the R input stage in place, we linted the slice with Verilator ``-Wall`` at the full, layout
and formal sizes and with slang at full size, checked the Verible format and ran ``make elab``.
With ``COVERAGE=0`` on the slice as merged, ``smoke_paths``, ``reset_first_cycle``,
``reset_mid_traffic``, ``random_traffic`` (seeds 1 to 4 small, seed 1 ``one_credit``),
``random_traffic_full`` seed 5, ``corner_fill_interleave``, ``corner_r_stage``,
``corner_read_wb_buffer``, ``axi_errors``, ``axi_comb_paths``, ``axi_bready_after_reset``,
``registers``, ``perf_read_hits`` and ``perf_stream_miss`` (0.444 lines per cycle on AXI R, as
before the stage) passed. ``random_traffic_full`` seed 6 then failed its own check that every
tracker was seen busy. Probes in a scratch copy showed that on that seed the pool peaked at 63
busy trackers, with and without the stage the limit of outstanding requests was mostly taken by
writes waiting for write-back credits, and other seeds filled the pool with the stage as often as
without it. The test now sends a burst of read misses in its slow phase and checks the pool
directly, and both seeds pass (top-level test plan).

``make formal`` with the tasks ``progress``, ``progress_meet``, ``progress_meet_merge`` and
``progress_reach`` gave the results of the formal note unchanged. Both bounded proofs found no
counterexample at their depths with the same bounds, and the two reach tasks failed as expected
in frames 26 and 28.

With read IDs in rotation, we ran ``make lint``, which covers Verilator ``-Wall`` and slang at the
full, layout and formal sizes and on the synthesis list, the formal harnesses and the Verible
format. With ``COVERAGE=0`` and a reference model that checks ``ARID`` against the rotation,
``smoke_paths``, ``corner_r_stage``, ``corner_fill_interleave``, ``axi_errors``,
``axi_comb_paths``, ``reset_mid_traffic`` and ``perf_stream_miss`` passed at the sizes that
``dv/tests/list.txt`` gives them. ``perf_stream_miss`` measured 0.500 lines per cycle on AXI R over
20,000 cycles. On the merged slice, with the tracker keeping its fill buffer, every test of the
list at the small and ``one_credit`` sizes passed (68 runs, ``COVERAGE=0``), as did
``axi_id_rotation``, ``smoke_paths``, ``reset_mid_traffic``, ``corner_fill_interleave``,
``corner_r_stage``, ``trk_commit_load`` and the four performance tests at full size. ``perf_stream_slices`` gave 0.500 lines per cycle in each of its ten streams. ``make
formal`` gave every task its expected result, ``M24`` was killed and ``M23`` proved equivalent
again (mutation note), and ``make pnr-awl_axi`` passed (synthesis note, section "Unit layouts").
