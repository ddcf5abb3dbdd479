=========================
awl slice interface
=========================

The slice is one bank of a sliced last-level cache. It holds 2 MiB in 2,048 sets of 16 ways with
64-byte lines, keeps up to 64 line misses in flight, and serves three requesters: cores (reads and
write-backs), I/O agents that stash lines into the cache, and software through APB registers.
Memory sits behind an AXI4 master port. Everything runs on one clock, ``i_clk``, with one
synchronous active-low reset, ``i_rst_n``.

Every request is serialized through one tag pipeline that makes one decision per cycle. The cycle
in which an operation leaves the pipeline with its decision is its commit, and the order of commits
is the slice order. Every read returns the data of the last write to its line that committed before
it.

The registers and their fields are specified in the document "Register map", which also derives
the completion bound of a maintenance command.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``SETS``
     - 2048
     - sets, a power of two from 4 to 2048
   * - ``WAYS``
     - 16
     - ways per set, 4 to 16
   * - ``TRACKERS``
     - 64
     - line miss trackers, 4 to 64
   * - ``WB_ENTRIES``
     - 16
     - write-back buffer entries, 4 to 16
   * - ``RD_CREDITS``, ``WB_CREDITS``, ``ST_CREDITS``
     - 16, 8, 8
     - credits of each request class, 1 to 16

The formal build uses ``SETS = 4``, ``WAYS = 4``, ``TRACKERS = 4``. The layout build uses
``SETS = 256``. Fixed widths and encodings are in ``rtl/awl_pkg.sv``.

Addresses
=========

A byte address is 48 bits. The line address is ``addr[47:6]`` (42 bits). With ``S = log2(SETS)``,
the set index is ``addr[6+S-1:6]`` and the tag is ``addr[47:6+S]`` (31 bits at full size).

Slice hash
----------

The upstream interconnect sends a line to slice ``slice_of(line)``, the XOR of the line address
folded into 5 bits::

   slice_of(line)[k] = XOR of line[i] for every i in 0..41 with i mod 5 == k

A request whose line hashes to a slice other than ``i_slice_id`` is misrouted (see Errors). The
testbench generates addresses with the same function, ``awl_pkg::slice_of``.

Ports
=====

Clock, reset and identity
-------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock, 480 MHz target
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_slice_id``
     - in
     - 5
     - this slice's number, static while out of reset
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, high while any enabled interrupt status bit is set

Core request and write data
---------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_creq_valid``, ``o_creq_ready``
     - in, out
     - 1, 1
     - request handshake
   * - ``i_creq_addr``
     - in
     - 48
     - byte address, bits 5:0 ignored
   * - ``i_creq_opcode``
     - in
     - 2
     - 0 read, 1 full-line write, 2 partial write, 3 reserved
   * - ``i_creq_pid``
     - in
     - 5
     - partition ID
   * - ``i_creq_src``
     - in
     - 8
     - source ID, returned with the response or completion
   * - ``i_creq_tag``
     - in
     - 6
     - request tag, returned with the response or completion
   * - ``i_cwd_valid``, ``o_cwd_ready``
     - in, out
     - 1, 1
     - write-data handshake
   * - ``i_cwd_data``
     - in
     - 256
     - one half line, beat 0 holds bytes 0 to 31
   * - ``i_cwd_be``
     - in
     - 32
     - byte enables, used by partial writes only
   * - ``i_cwd_last``
     - in
     - 1
     - high on beat 1

Core response and completion
----------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_crsp_valid``, ``i_crsp_ready``
     - out, in
     - 1, 1
     - read response handshake
   * - ``o_crsp_data``
     - out
     - 256
     - beat 0 holds bytes 0 to 31
   * - ``o_crsp_src``, ``o_crsp_tag``
     - out
     - 8, 6
     - source ID and tag of the read
   * - ``o_crsp_status``
     - out
     - 2
     - 0 OK, 1 ERR, 2 POISON, the same on both beats
   * - ``o_crsp_last``
     - out
     - 1
     - high on beat 1
   * - ``o_ccmp_valid``, ``i_ccmp_ready``
     - out, in
     - 1, 1
     - write completion handshake
   * - ``o_ccmp_src``, ``o_ccmp_tag``
     - out
     - 8, 6
     - source ID and tag of the write
   * - ``o_ccmp_status``
     - out
     - 2
     - 0 OK, 1 ERR

Credit returns
--------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_crd_rd``
     - out
     - 1
     - one RD credit returned per cycle high
   * - ``o_crd_wb``
     - out
     - 1
     - one WB credit returned per cycle high
   * - ``o_crd_st``
     - out
     - 1
     - one ST credit returned per cycle high

Stash request, data and completion
----------------------------------

The stash port has the core port's format with two more request fields.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_sreq_valid``, ``o_sreq_ready``
     - in, out
     - 1, 1
     - request handshake
   * - ``i_sreq_addr``, ``i_sreq_opcode``, ``i_sreq_pid``, ``i_sreq_src``, ``i_sreq_tag``
     - in
     - 48, 2, 5, 8, 6
     - as on the core port; only opcodes 1 and 2 are legal
   * - ``i_sreq_hint``
     - in
     - 1
     - stash field: 0 LLC only, 1 LLC plus a prefetch hint
   * - ``i_sreq_core``
     - in
     - 6
     - core that receives the hint
   * - ``i_swd_valid``, ``o_swd_ready``, ``i_swd_data``, ``i_swd_be``, ``i_swd_last``
     - in, out
     - 1, 1, 256, 32, 1
     - stash write data, as ``i_cwd_*``
   * - ``o_scmp_valid``, ``i_scmp_ready``, ``o_scmp_src``, ``o_scmp_tag``, ``o_scmp_status``
     - out, in
     - 1, 1, 8, 6, 2
     - stash completion, as ``o_ccmp_*``

Hint
----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_hint_valid``, ``i_hint_ready``
     - out, in
     - 1, 1
     - hint handshake
   * - ``o_hint_core``
     - out
     - 6
     - target core
   * - ``o_hint_line``
     - out
     - 42
     - line address of the stashed line

AXI4 master
-----------

All five channels are standard AXI4 with 48-bit addresses, 256-bit data and 4-bit IDs. Ports are
named ``o_axi_<signal>`` for outputs and ``i_axi_<signal>`` for inputs (``o_axi_awid``,
``i_axi_awready``, ``o_axi_wdata``, ``i_axi_bresp``, ``i_axi_rdata`` and so on). The slice drives
these fixed values:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``AxLEN``, ``AxSIZE``, ``AxBURST``
     - 1 (two beats), 5 (32 bytes), INCR
   * - ``AxADDR[5:0]``
     - 0, every burst is one whole line
   * - ``AxLOCK``, ``AxPROT``, ``AxQOS``
     - 0
   * - ``AxCACHE``
     - 4'b0011
   * - ``ARID``
     - in rotation, section "Memory port"
   * - ``AWID``
     - write-back entry number

APB4 slave
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``i_apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``i_apb_pwdata``, ``i_apb_pstrb``, ``i_apb_pprot``
     - in
     - 32, 4, 3
     - write data, strobes, protection (ignored)
   * - ``o_apb_prdata``, ``o_apb_pready``, ``o_apb_pslverr``
     - out
     - 32, 1, 1
     - read data, ready, error

Transactions
============

Reads
-----

A read (core port, opcode 0) returns one line in two beats on the response channel. Beat 0 comes
first, and beat 1, with ``o_crsp_last`` high, is valid in the cycle after beat 0 is taken, so the
beats of one response are contiguous. Responses to different reads can come in any order, also
for reads to the same line. The status is the same on both beats:

- OK: the data is the line's latest value in slice order.
- POISON: at least one 64-bit word of the line had an uncorrectable error. The words without an
  error carry good data, and the others carry what was read.
- ERR: the request was misrouted or illegal, or the memory returned an error for the line. The data
  is zero.

Writes
------

A full-line write (opcode 1) replaces the line. A partial write (opcode 2) replaces the bytes whose
enables are set and leaves the others. Each write has two data beats on its class's data channel.
Write data is sent in request order, and the beats of a write can be sent in the cycle its request
is accepted or later, never earlier. ``o_cwd_ready`` (``o_swd_ready``) is low while no accepted
write is waiting for data. Byte enables are ignored for full-line writes. A full-line write or
stash that misses and allocates installs the line without reading memory.

Every write gets exactly one completion once it has committed, with status OK, or ERR when it was
misrouted or illegal. A completion says that every later read of the line, from any requester,
returns this write's data or a later one. It does not say that the data has reached memory.

Stashes
-------

A stash is a write on the stash port. What it does depends on the stash mode register
(``CTRL.STASH_MODE``) and its partition:

.. list-table::
   :header-rows: 1

   * - Stash mode
     - Hit
     - Full-line miss
     - Partial miss
   * - off
     - line updated, dirty
     - written to memory, no allocation
     - written to memory, no allocation
   * - LLC only
     - line updated, dirty
     - line allocated, dirty
     - written to memory, no allocation
   * - LLC plus hint
     - as LLC only, then a hint if ``i_sreq_hint``
     - as LLC only, then a hint if ``i_sreq_hint`` and the line was allocated
     - written to memory, no allocation, no hint

A stash takes the stash mode in force in the cycle it is accepted, so a mode change applies to
stashes accepted after it. A full-line stash miss does not allocate when its partition is at or
over its maximum occupancy (whatever its enforcement mode) or has an empty way mask in way-mask or
quota mode. It is then written through to memory and sends no hint. A stash allocation follows its
partition's way mask and quota but ignores the partition's no-allocate policy.

A hint is queued only after the stash's data has been written into the cache's data bank. The hint
queue holds 32 hints. A new hint equal to a queued one (same line and core) is merged into it. A
new hint that finds the queue full is dropped and counted (``HINT_DROP_COUNT``), even when the
queue head leaves in the same cycle. A new hint equal to the head that leaves in that cycle is
merged into it and is not sent again. A stalled hint channel never stalls a request.

Flow control
============

Every output valid of a valid/ready channel (``o_crsp_valid``, ``o_ccmp_valid``,
``o_scmp_valid``, ``o_hint_valid``, ``o_axi_awvalid``, ``o_axi_wvalid`` and ``o_axi_arvalid``)
stays high with its payload unchanged until the handshake, or until a reset.

Credits
-------

Requests come in three credit classes: RD (core reads and reserved opcodes), WB (core writes) and
ST (stash port). A requester keeps one counter per class. It starts at zero, is incremented for
every cycle the matching ``o_crd_*`` is high, and is decremented for every request sent in that
class. A request is sent only with a credit of its class. The slice accepts every credited request
in the cycle it is presented (``o_creq_ready`` and ``o_sreq_ready`` are high whenever the slice is
out of reset and its initialization is done), so a full class never blocks another.

After reset and the tag initialization walk, the slice returns ``RD_CREDITS``, ``WB_CREDITS`` and
``ST_CREDITS`` credits, one per cycle on each class's line. A read's credit comes back once the read
has committed. The credit of a misrouted or illegal read can come back before its ERR response has
been taken. A write's or stash's credit comes back once its data has been taken from the ingress
buffer into a data bank or the write-back buffer, and its completion has been accepted. Requesters
clear their credit counters whenever the slice is reset.

Response and completion channels must be drained by the receiver without depending on any request
channel. Backpressure on them delays the slice but never loses data.

Ordering
========

Slice order is commit order. The rules seen at the ports are:

- A read returns the data of the last write (of any class) to its line that committed before the
  read.
- Two requests of one class to the same line commit in the order they were accepted.
- Requests of different classes are not ordered before they commit. A requester that needs a read
  to see its own write waits for the write's completion before it sends the read.
- Responses and completions of different requests can come in any order.
- A hint for a stash is sent after that stash's data is in the cache. Hints are not ordered with
  respect to responses or completions.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - two requests to one line in the pipeline
     - never: the second is held at issue until the first has committed
   * - read to a line with a miss in flight
     - merged into the line's tracker, up to four reads. A fifth read sleeps until the tracker
       closes and then hits.
   * - write to a line with a miss in flight
     - sleeps until the tracker closes, then hits the installed line, or misses when the read did
       not allocate
   * - read to a line whose evicted dirty copy is in the write-back buffer (full line)
     - answered from the write-back buffer without allocation when its search in P1 finds that
       entry's B not yet arrived. The forward can then commit up to three cycles after the B. A
       read whose search finds the B arrived is returned with ``RET_LINE_BUSY`` and replays once
       the entry is freed.
   * - read to a line with a partial write-around in the write-back buffer
     - a tracker is allocated, and its AXI read waits until that entry's B has arrived
   * - write or stash to a line in the write-back buffer
     - sleeps until the entry is freed, then runs normally
   * - allocating miss to a set whose candidate ways are all held by trackers
     - sleeps until a tracker closes
   * - two misses of one set in flight
     - always get different ways
   * - maintenance on a way held by a tracker
     - retried until the tracker closes
   * - reads to one data bank
     - served in commit order per bank, responses of different banks in any order
   * - reads merged into one tracker
     - answered from the fill buffer in merge order, each with two contiguous beats
   * - B responses for different write-back entries
     - any order; an entry is freed after its B and its last forward

Partitions
==========

Each of the 32 partitions has a table entry and an occupancy counter. A request carries its
partition ID. The owner of a line is the partition that allocated it, and hits never change it.

.. list-table::
   :header-rows: 1

   * - Field
     - Reset
     - Meaning
   * - way mask
     - all ways
     - ways the partition may allocate into
   * - minimum
     - 0
     - lines held before the partition is protected from eviction
   * - maximum
     - 65535
     - lines the partition may hold in quota mode (the reset value never limits)
   * - mode
     - off
     - off, way mask, way mask plus quota
   * - no-allocate
     - 0
     - misses of this partition do not allocate

Enforcement modes:

- Off: a miss of the partition may allocate into any way, and its own mask and quota are ignored.
- Way mask: victims are chosen only among the ways of the mask.
- Way mask plus quota: as way mask, and a partition whose occupancy is at or over its maximum may
  replace only its own lines, and an invalid way is not one of them. If it has no own line in the
  mask's ways of the set, it does not allocate. If its own lines there are all held by open
  trackers, the request sleeps until a tracker closes, as when every candidate is held, and then
  chooses again.

A miss that does not allocate (no-allocate policy, quota with no own line, or an empty mask) is
still served, and it never waits for a held way, even in a set whose ways are all held by
trackers. A read is answered from the fill buffer, a full-line write is written through to memory,
and a partial write is written around.

The way mask has 16 bits at every size, and bit ``w`` allows way ``w``. Bits at or above ``WAYS``
are ignored. They matter only in builds with fewer than 16 ways, such as the small test
configuration and the formal build. A mask with no bit set below ``WAYS`` is an empty mask. In
way-mask and quota modes a miss of its partition does not allocate. A mask with bits set both
below and above ``WAYS`` allocates only into its ways below ``WAYS``. What the mask registers read
back is given in the register map document (section "Partition staging").

Victim choice
-------------

The candidate ways are the ways allowed by the mode and mask, minus the ways held by open trackers.
The victim is chosen by tier, lowest first:

#. invalid ways
#. lines whose owner is over its maximum (occupancy > maximum)
#. lines whose owner is above its minimum (occupancy > minimum)
#. all other lines

The tiers compare the owner's occupancy with the owner's maximum and minimum whatever the owner's
enforcement mode.

Within a tier the replacement is 2-bit RRIP: a new line is inserted with RRPV 2, a hit sets RRPV 0,
and the victim is the lowest-numbered way with the highest RRPV. The candidate ways are aged in the
same row write by the amount that brings the victim to 3. Lookup compares all ways whatever the
mask, so lines in ways removed from a mask still hit and are still written until they are evicted.

Table updates and occupancy
---------------------------

Software writes an entry into staging registers and applies it with one commit write. The whole
entry changes in one cycle. Every operation takes one snapshot of its partition's entry when it
enters the pipeline, so it never sees half an update, and traffic never stalls. A shrunken mask
leaves lines in place until they are evicted, and dirty lines in removed ways are written back when
they are evicted or cleaned.

The counters change at commit: the allocating partition gains a line, and the owner of an evicted
or invalidated line loses one. At every quiescent point each counter equals the number of valid
lines owned by its partition. The over-maximum, at-maximum and above-minimum flags used by victim
choice and by stashes are registered from the counters one cycle after a change. Operations already
in the pipeline decide with the older flags, so a partition in quota mode can exceed its maximum by
at most 6 lines.

Memory port
===========

Each line miss takes one tracker and sends one AR. The slice gives read IDs in rotation over
``N = min(TRACKERS, 16)`` IDs (16 at full size): AR ``k`` after a reset, counted from 0, has
``ARID = k mod N``. At most ``ceil(TRACKERS / N)`` reads of one ID (four at full size) are
outstanding, and the next AR waits while its ID has that many, so one slow ID holds back every
later AR. The slice counts a read until its last beat has left the R input stage described below,
so that AR can follow the handshake of that beat by a few cycles. Read bursts of different IDs can
return in any order with their beats interleaved. Each read ID has one fill buffer. Bursts of one
ID are ``N`` ARs apart, so with a memory that answers in AR order the fill buffer of an ID is free
again before the next burst of that ID arrives.

No AXI output depends on an AXI input within a cycle (``i_rst_n``, which gates the valids and readies as section "Reset" says, is not an AXI input here). R beats enter a two-beat input
stage, and ``o_axi_rready`` comes from its registers. A beat leaves the stage, or passes straight through it, into the
fill buffer of its ID, at most one beat per cycle. A second beat can leave once its first beat has
left, and a first beat can leave once the fill buffer of its ID is free. Beats of one ID leave in order, and a beat can
pass a waiting beat of another ID. Out of reset, ``o_axi_rready`` is low in a cycle only when two
beats were waiting in the stage at the end of the cycle before, so it falls only in the cycle after
a beat was taken. A fill buffer is freed by its fill command, which never waits for an R beat, so a full
stage always drains.

Each write-back entry ``e`` writes with ``AWID = e``. The order of AW across different lines is
free. AW for a line is sent only after the B of the previous write burst for that line, so the
slice never has two write bursts for one line in flight, and the writes of one line reach memory in
slice order. The slice sends W beats in AW order, and the two beats of a burst are contiguous. Full
lines are written with every strobe set. A partial write-around is written with its byte enables
as strobes, and a beat can have no strobe set. The slice never reads a line from memory while a
write-back entry for that line exists.

``o_axi_bready`` and ``o_axi_rready`` are low while ``i_rst_n`` is low and in the first cycle after
it. From the second cycle on, ``o_axi_bready`` is high and ``o_axi_rready`` follows the rule above.
No AW can have been sent before then, so no B is missed.

Dirty data reaches memory exactly once for every eviction or clean of a dirty line.

Errors
======

.. list-table::
   :header-rows: 1

   * - Error
     - Outcome
   * - misrouted request (``CTRL.MISROUTE_EN`` set)
     - never enters the pipeline. A read gets a response with status ERR, a write or stash a
       completion with status ERR, and the write's data is discarded. The address is logged in
       ``MISROUTE_LOG``, ``MISROUTE_COUNT`` is incremented and ``IRQ_STATUS.MISROUTE`` is set. A
       request takes the ``CTRL.MISROUTE_EN`` in force in the cycle it is accepted.
   * - reserved opcode (core), read or reserved opcode (stash port)
     - handled like a misroute, but without log, count or ``IRQ_STATUS.MISROUTE`` unless it is
       also misrouted. A reserved opcode on the core port uses an RD credit and gets an ERR
       response. A read or reserved opcode on the stash port uses an ST credit, sends no data and
       gets an ERR completion.
   * - RRESP not OKAY on either beat of a fill
     - every read merged into the tracker gets status ERR. A way allocated for the line is
       invalidated (its owner's counter is decremented) before the tracker frees. Logged in
       ``AXI_ERR_LOG``, counted in ``AXI_RD_ERR_COUNT``, ``IRQ_STATUS.AXI_RD`` set.
   * - BRESP not OKAY
     - the write-back entry is freed as usual and the data is lost. Logged with its line address in
       ``AXI_ERR_LOG``, counted in ``AXI_WR_ERR_COUNT``, ``IRQ_STATUS.AXI_WR`` set.
   * - single-bit ECC error in a data word
     - corrected in the response, the write-back and the merge. Logged in ``ECC_LOG``, counted in
       ``ECC_CORR_COUNT``, ``IRQ_STATUS.ECC_CORR`` set. The stored word is corrected the next time
       the line is written.
   * - double-bit ECC error in a data word
     - a read returns POISON. An eviction or clean still writes the line to memory. A partial
       write that merges into the line writes that word back with poisoned check bits, so later
       reads still return POISON. Logged in ``ECC_LOG``, counted in ``ECC_UNCORR_COUNT``,
       ``IRQ_STATUS.ECC_UNCORR`` set.
   * - tag parity error on a way
     - the way is treated as a miss and invalidated. The lookup that finds it does nothing else: it
       drops the lowest way with bad parity in its row write and is returned with ``RET_REPLAY``
       and ``par_repair`` set, then replays. With good state parity the owner's counter is
       decremented, and a dirty line is counted in ``LOST_DIRTY_COUNT`` and sets
       ``IRQ_STATUS.LOST_DIRTY``. With bad state parity the owner is unknown, and the sticky
       ``STATUS.OCC_INEXACT`` says that the counters may be off. Counted in ``TAG_PARITY_COUNT``,
       logged with set and way in ``TAG_PARITY_LOG``, ``IRQ_STATUS.TAG_PARITY`` set.
   * - illegal APB access
     - ``o_apb_pslverr`` with the access's ``o_apb_pready``, no register changes (see the register
       map document)

Error injection registers (``INJECT``) corrupt the next data bank write (one or two data bits of
word 0) or the next tag row write (the tag parity bit of the written way), so that each path above
can be tested. A data injection is taken by the first data bank write after the bit is set, which
can be a fill or the write of another request. A fill or full-line write takes it when its bank
write is granted and a partial write at its merge, and the bit reads as clear from the second cycle
after that (the cycle of the setup phase of a read). The slice gives no bound from a write's
completion to the clear, because the bank write waits for the commands queued ahead of it in its
bank, and a read response among them waits for room on the response channel. The tests poll for
``2 x BANK_Q_DEPTH + 4`` cycles after the completion of the write, with the response channel ready.

Reset
=====

Reset clears all control state. RAM contents are not reset and are never read before they are
written. After ``i_rst_n`` rises, the slice invalidates every tag row, all four tag banks in
parallel, in ``SETS / 4`` cycles. Until that walk ends, the request and write-data ``ready``
outputs are low, no credit is returned and every output ``valid`` is low. Every ready, valid and
credit output of the slice, ``o_axi_bready``, ``o_axi_rready`` and ``o_apb_pready`` included, is low
in every cycle in which ``i_rst_n`` is low, the first one included, because each is gated with
``i_rst_n``. So are ``o_apb_prdata`` and ``o_apb_pslverr``. A valid can therefore fall without a
handshake when a reset comes.

The start-up cycles are fixed. We count the first cycle with ``i_rst_n`` high as cycle 1:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 1 to ``SETS / 4``
     - initialization walk
   * - ``SETS / 4 + 1``
     - ``STATUS.INIT_DONE`` reads 1 in an access whose setup phase is in this cycle or later
   * - ``SETS / 4 + 2``
     - request ports ready, first operation of a held maintenance command accepted
   * - ``SETS / 4 + 3``
     - first cycle of the initial credits, after which each class's line stays high until its
       ``*_CREDITS`` credits are returned

The first credited request is therefore accepted in the cycle it is presented. The tests accept
the first credit up to 4 cycles after the last cycle of the walk.

APB is usable from the first cycle after reset. A maintenance command written during the walk is
held and starts when the walk ends.

A reset in mid-traffic drops all work in flight, including dirty lines in the cache and in the
write-back buffer. ``i_rst_n`` is the AXI interface reset (ARESETn), so the memory side must be
reset together with the slice, as AXI4 requires of both ends of an interface. The requesters and
the hint receiver are reset with the slice too. Each clears its credit counters and drops what it
had partly sent or received when ``i_rst_n`` fell: a request not yet taken, the remaining data
beats of an accepted write or stash, and the remaining beat of a response.

Maintenance
===========

Software can clean or invalidate lines by address range or by partition under live traffic, one
command at a time. A command walks every set and way, set 0 way 0 first, as single pipeline
operations through the maintenance slot of the arbiter. A way matches when it is valid and either
its line address lies in ``[MAINT_LO, MAINT_HI]`` (line addresses, inclusive) or its owner is the
command's partition.

- Clean writes a matching dirty line back and leaves it valid and clean.
- Invalidate writes a matching dirty line back and then drops it, decrementing its owner's counter.

Lines written after the walk has passed their set keep their new state. The command completes
when the walk has committed its last operation and every write-back entry that was occupied at that
moment, including one taken by that commit, has been freed, so that every line that was dirty
before the command is in memory. Completion clears ``MAINT_STATUS.BUSY``, sets
``MAINT_STATUS.DONE`` and ``IRQ_STATUS.MAINT_DONE``, and sets ``MAINT_STATUS.WR_ERR`` on a
BRESP error in the window that the register map gives (section "Maintenance"). A command written
while one runs is refused with ``o_apb_pslverr``.

The command adds two short latencies to its walk and write-backs:

- The first operation is offered to the maintenance slot in the cycle after the access phase of
  the ``START`` write, and it is accepted in that cycle, because every maintenance entry is free
  between commands.
- ``MAINT_STATUS`` and ``IRQ_STATUS.MAINT_DONE`` show the completion from the second cycle after
  the later of the last commit and the free of the last recorded entry (the cycle of the setup
  phase of a read). An entry without pending forwards is freed in the cycle after its B
  handshake, so the completion then shows from the third cycle after the last B.

The tests allow 16 cycles for these two latencies together.

Internal interfaces
===================

The rest of this note fixes what passes between the units. Types are in ``awl_pkg``.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - ``awl_ingress`` issues one ``pipe_op_t``. Tag bank select, SRAM address, partition entry
       snapshot (``o_part_pid`` to ``awl_part``).
   * - P1
     - tag SRAM access. Tracker and write-back search launched (``o_lk_*`` to ``awl_mshr``).
   * - P2
     - row out, parity check, tag compare, per-way replacement keys. Search results arrive
       (``i_lk_*``, registered in ``awl_mshr``). Stash quota query (``o_stash_pid``).
   * - P3
     - forwarding, hit or miss, victim pick, reservation of tracker, write-back entry and bank
       queue slots counting the operation in P4.
   * - P4
     - commit: row write, ``o_commit`` to every unit.
   * - P5, P6
     - no work. The operations that committed one and two cycles before the one in P4 are kept as
       entries of the forwarding window.

The pipeline never stalls. The tag bank of a set is ``tag_bank_of(set)``, the 2-bit XOR fold of the
set index. The data bank of a set is ``set[1:0]``.

Forwarding. Each tag bank has a row write buffer of one row. A row write goes straight to the RAM
when its bank is not read in that cycle, and into the buffer when it is. The buffer writes its row
to the RAM in a cycle in which the bank is neither read nor written. The row read of an operation
is launched in P0, the buffer is searched for its set in P1, and in P2 a buffered row replaces the
RAM row. The row therefore holds every commit up to the one in P4 in the operation's P0 cycle.

The three commits after that one can still have changed the row. They are the operations in P4,
P5 and P6 while the operation is in P3, and they form the forwarding window. P3 merges, newest
first, the rows of the window entries of the same set, and takes from them the ways they allocated
and the trackers and write-back entries they took.

``o_tag_bank_busy[b]`` says the buffer of bank ``b`` holds a row, and issue prefers other banks.
``o_tag_bank_stall[b]`` says the buffer holds a row and P4 writes a row to bank ``b`` in this
cycle, so a read of the bank would leave no room. Issue to bank ``b`` must not happen in that cycle.

Reservation and return. Trackers, write-back entries and data bank queue slots are reserved in P3.
An operation whose row change includes allocation, invalidation or a dirty bit always commits. An
operation that cannot get what it needs is returned in P4 with ``ret = 1`` and a reason, and has no
other effect. Only replacement state can be lost by a return (for example a read that would merge
into a tracker that sealed between P2 and P4, ``RET_REPLAY``).

The search of P1 sees the tracker and write-back state that holds the same commits as the row, so
its results miss the commits of the forwarding window. A merge or forward found in P2 is checked
twice more. P3 returns the operation with ``RET_REPLAY`` when a window entry allocated that tracker
or write-back entry, and P4 returns it when ``i_trk_sealed[trk]`` or ``i_trk_free[trk]`` (merge)
or ``i_wb_free[wb_ref]`` (forward) is set. ``awl_mshr`` never frees a write-back entry in the
cycle a forward to it commits, and a reader merged in the cycle its tracker seals is included in
the fill. A read or write whose line was written back by a window entry (a victim or a clean of its
set) is returned with ``RET_LINE_BUSY``, because the search could not see that write-back entry.
A read miss waits for the B of the entry its search found (``trk_wait_wb``) only when that entry
was not taken again by a window entry or by the read's own victim, since a re-taken entry has
already had its B.

Every request that is returned for want of a tracker (``RET_TRK_FULL``) holds a tracker
reservation from that return until it commits, whatever its later returns, and the same holds for
write-back entries (``RET_WB_FULL``). A request can hold both. Free members of a pool are kept for
its holders in age order:

- a holder takes a member only when more are free than there are older holders of that pool;
- a request that holds no reservation takes one only when more are free than there are holders.

The number of holders can exceed the number of free members. Holders are counted as they stand in
the P3 cycle of the operation that is checked. An older holder whose commit took its member before
that cycle is no longer one, and the operation in P4 counts once, by its take when it takes a
member and as an older holder when it is one and does not. Ingress sends the count of holders of
each pool (``o_resv_trk_count``, ``o_resv_wb_count``), with every issue whether the operation holds
each reservation (``o_issue_resv``, ``resv_hold_t``), and in the P3 cycle of every operation its
rank (``o_p3_rank``, ``resv_rank_t``). The rank holds, for each pool, the number of older holders
other than the operation in P4 (``trk``, ``wb``) and whether the operation in P4 is an older holder
(``trk_p4``, ``wb_p4``). The tag pipeline applies the rule in P3 with these counts and with a
count of free members registered in the cycle before, so a member may be refused for one cycle
after it was freed, or after a holder in P4 committed without taking one.

A return that gives a request its reservation wakes it at once, because the pool it was refused
may still have free members. A holder that commits without taking a member of its pool wakes the
sleepers of that pool, because a younger holder may have been refused for that reservation alone.
Otherwise a holder that is refused sleeps as before.

This cannot deadlock. The oldest holder of a pool needs one free member, so it is refused only
while every member is in use, and the next free event wakes it. A younger holder is refused only
while members are in use or the free ones are kept for older holders. Every older holder commits in
time, because what it may wait for otherwise (a tracker close, a freed write-back entry, an older
request of its line or set) needs no new member of the pool. Its commit either takes a member,
whose release is a free event, or wakes the sleepers of the pool directly.

Issue rules (``awl_ingress``)
-----------------------------

- An operation is issued only when no operation to its line is in P0 to P4, no older entry of its
  class to its line is uncommitted, its tag bank is not stalled, and its data bank has at least
  two free queue slots counting those reserved by operations in P0 to P4 (two per operation).
- Classes RD, WB, ST and MT share the pipeline by weighted round robin with weights from
  ``ARB_WEIGHT`` (a weight of 0 counts as 1). Class IN has priority over all.
- Within a class, woken entries go oldest first, ahead of entries that have never issued.
- An RD, WB or ST entry is not issued while an older RD, WB or ST entry that was returned for its
  line (``RET_LINE_BUSY``) still waits, asleep or woken and not yet replayed. A read, a full-line
  write, or a full-line stash with stash mode not off is not issued while an older RD, WB or ST
  entry returned with ``RET_SET_FULL`` for its set still waits. Ingress cannot know at issue
  whether an entry will hit, so the second rule holds every entry that may allocate. Maintenance
  and internal operations are neither held nor waited for, because a fill-error operation held
  behind a line sleeper would keep that line's tracker open. Without these two rules a younger
  read can take the line's new tracker or the set's freed way at every close, and the older
  request can starve (the protocol models show both cases).
- An entry that has been eligible for 128 cycles without issue becomes urgent. Urgent entries go
  oldest first, ahead of the weighted round robin, so every RD, WB, ST and MT entry issues within
  ``128 + N - 1`` eligible cycles, ``N`` being the sum of the RD, WB and ST credits and
  ``MT_DEPTH`` (163 at the defaults), not counting cycles taken by class IN.
- A read, maintenance or class IN entry becomes eligible in the cycle after its acceptance, and a
  write in the cycle after its second data beat, unless a rule above holds it.
- An operation is picked in one cycle and issued in the next, so a read picked in its first
  eligible cycle is issued two cycles after its acceptance and commits four cycles later. A class
  IN operation that no rule holds is picked in the cycle after its acceptance. If its tag bank
  stalls in the issue cycle, an operation is not issued and stays eligible. The tests allow 4
  cycles from acceptance to issue on top of the eligible cycles of the bound above, and two picks
  of other classes after a class IN acceptance.
- ``awl_data`` never releases a slot in the cycle of that slot's commit.
- A returned entry sleeps with its reason. ``RET_SET_FULL``, ``RET_TRK_FULL`` and
  ``RET_LINE_BUSY`` wake on ``i_evt_trk_close``, ``RET_WB_FULL`` and ``RET_LINE_BUSY`` wake on
  ``i_evt_wb_free``, and ``RET_BANK_FULL`` and ``RET_REPLAY`` wake at once. An event seen between
  the entry's issue and its return wakes it as soon as it sleeps.
- A read's header entry is freed at commit. A write's entry keeps its data slot until
  ``i_slot_release`` for it and its completion has been sent.

Commit record
-------------

``o_commit`` (``commit_t``) is valid for one cycle per operation leaving P4. With ``ret = 1`` only
``reason`` and ``op`` are meaningful, except for a parity repair (``par_repair``), whose ``set``,
``way``, ``occ_dec``, ``occ_dec_pid`` and ``evict`` also hold. Otherwise:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``set``, ``way``
     - the set, and the way that hit, was allocated or was acted on by maintenance
   * - ``hit``
     - tag hit on a valid way with no open tracker for the line
   * - ``trk_alloc``, ``trk``, ``trk_has_way``
     - a tracker ``trk`` is allocated for ``op.line``, installing into ``set``/``way`` when
       ``trk_has_way``, and holding ``op.src``/``op.rtag`` as its first reader
   * - ``trk_merge``, ``trk``
     - ``op.src``/``op.rtag`` is added as a reader of tracker ``trk``
   * - ``trk_wait_wb``, ``wb_ref``
     - the new tracker sends AR only after entry ``wb_ref`` has its B
   * - ``wb_alloc``, ``wb``, ``wb_kind``, ``wb_line``
     - write-back entry ``wb`` is allocated for line ``wb_line``
   * - ``wb_fwd``, ``wb_ref``
     - the read is answered from the line store of entry ``wb_ref``
   * - ``bank_rd_wb``
     - read ``set``/``way`` into the line store of entry ``wb`` (victim or clean)
   * - ``bank_rd_rsp``
     - read ``set``/``way`` and answer ``op.src``/``op.rtag``
   * - ``bank_wr_full``, ``bank_wr_part``
     - write or merge the data of slot ``op.cls``/``op.slot`` into ``set``/``way``
   * - ``store_from_slot``
     - copy the data and byte enables of the slot into the line store of entry ``wb``
   * - ``occ_inc``, ``occ_dec``, ``occ_dec_pid``
     - ``op.pid`` gains a line, ``occ_dec_pid`` loses one
   * - ``complete``, ``status``
     - a completion is owed for this write
   * - ``llc_written``
     - the write's data goes into the data bank (hit or allocation)
   * - ``evict``
     - a valid line left the cache (replacement or invalidation)

Bank commands of one commit enter their bank's queue in the order ``bank_rd_wb`` then the others,
so a victim is read before the new data is written into its way.

Trackers, write-back entries and memory (``awl_mshr``, ``awl_axi``)
-------------------------------------------------------------------

- Search: ``i_lk_line``/``i_lk_set`` in P1, results registered for P2. ``o_lk_trk_mergeable``
  means the tracker is open, not sealed and has fewer than four readers. ``o_lk_wb_fwd_ok`` means a
  full-line entry whose B has not arrived. A read that finds a partial entry allocates a tracker
  with ``trk_wait_wb``, which sends its AR once the entry is freed. A read that finds a full-line
  entry after its B is returned with ``RET_LINE_BUSY``. ``o_lk_held_ways`` are the ways of the set
  held by open trackers.
- ``o_trk_free``, ``o_wb_free``, ``o_trk_sealed`` are registered state vectors.
- A tracker is sealed when its fill has arrived (``i_fill_done_valid``), and closes on
  ``i_fill_closed_valid`` (the fill is written into the bank, or has no way). A failed fill with a
  way sends an ``OP_FILL_ERR`` operation through ``o_in_*`` and closes when that operation
  commits. ``o_evt_trk_close`` pulses for every close.
- The slice gives no cycle bound from the last R beat of a fill to the close of its tracker. The
  sealed trackers send their fill commands at most one per cycle in round-robin order, and a
  tracker is picked within ``8 x ceil(TRACKERS / 8)`` commands. Its bank write then waits for every
  command queued ahead of it in its bank, where a read response waits for room on the response
  channel. Tests that bound a wake from a fill allow 32 cycles for the close, with the response
  channel ready.
- ``o_ar_*`` carries a tracker and line to ``awl_axi``, which gives the AR the next read ID in
  rotation (section "Memory port") and keeps a FIFO of tracker numbers per ID, as deep as the
  limit of reads per ID (1 at the formal and small sizes). It takes an AR only while the FIFO of
  the next ID has room. It passes R beats from its input stage
  to the fill buffers (``o_r_*``) and reports ``o_fill_done_*`` with the second beat, including the
  read ID as ``o_fill_done_buf``. The tracker keeps that ID and sends it as ``buf_id`` of its fill
  command, so the fill command names the buffer that holds its line. A beat's RRESP, the pop
  of the tracker FIFO and the fill report follow the beat when it leaves the stage, not when the
  port takes it. The first beat of a burst leaves the stage only while ``i_fill_buf_busy[id]`` is
  low.
- A write-back entry issues AW (``o_aw_*``) once ``i_wb_ready_valid`` has marked its data present.
  ``awl_axi`` reads the line store for W (``o_ls_rd_*``, data one cycle later) and reports B by
  ``o_b_*``. The entry is freed after its B when its forward count is zero, with a pulse on
  ``o_evt_wb_free``. The count rises at each commit with ``wb_fwd`` and falls on
  ``i_fwd_done_valid``.

Data banks (``awl_data``)
-------------------------

- Four banks by ``set[1:0]``, row ``{set >> 2, way}``, each row 512 data and 64 check bits, busy
  two cycles per access, each fed by an in-order queue of ``BANK_Q_DEPTH`` commands.
  ``o_bank_q_free`` counts free queue slots per bank.
- A fill command (``i_fill``) answers each reader from the fill buffer and, with a way, writes the
  line into its bank after every older queued command for that row. ``o_fill_closed_*`` reports
  the bank write granted, or the command accepted when there is no way. The fill buffer stays
  busy until its readers are answered. The command can be accepted in the cycle in which the
  burst's second beat reaches ``awl_data`` (``o_r_*``) or later.
- The slot read port reads a whole line and its byte enables from an ingress slot. At most one
  slot is read per cycle, named by ``o_slot_rd_cls`` and ``o_slot_rd_slot`` while
  ``o_slot_rd_valid`` is high. ``i_slot_rd_data`` and ``i_slot_rd_be`` carry that line in the next
  cycle, with every byte enable set for a full-line write, and ``awl_data`` takes it in that
  cycle. ``o_slot_release`` (with ``o_slot_release_cls`` and ``o_slot_release_slot``) pulses in
  the same cycle, exactly once for every slot read, so it always names the slot read in the cycle
  before. Ingress must not write a beat into a slot in the cycle the slot is read. This holds
  because a slot is read only after both of its beats have arrived and its write has committed.
- A write that takes its line from a buffer (a full write, a partial write or a fill write) is
  granted the buffer read one cycle before the bank loads its SRAM request. A read hit queued
  behind such a write in an idle bank therefore issues three cycles after the write is granted,
  one cycle later than behind a read.
- ``o_wb_ready_*`` pulses when a line store entry holds its data, and ``o_fwd_done_*`` when a
  forward has been read out. A forward takes one queue slot of its set's bank, which bounds the
  forwards waiting for the response port.
- A merge that replaces every byte of a word that had a double-bit error writes that word with good
  check bits, because none of the old data survives. A merge that keeps any old byte of such a word
  writes it poisoned.

Tag row format
--------------

Each tag bank holds ``SETS / 4`` rows of ``WAYS`` way entries, way 0 in the low bits. A way entry
is, from the most significant bit, ``{tag, valid, dirty, pid[4:0], rrpv[1:0], tag_parity,
state_parity}``. ``tag_parity`` is the even parity of the tag and ``state_parity`` that of
``{valid, dirty, pid, rrpv}``. A row is stored in the RAM of bank ``tag_bank_of(set)`` at row
``set >> 2``. The testbench reads rows at quiescent points through
``u_tagpipe.g_bank[b].u_ram.mem[row]`` of the behavioural RAM model, after the row write buffers
have drained.

RAM wrappers
------------

Every array of more than 4,096 bits sits in a RAM wrapper from ``rtl/prim``. Simulation uses the
behavioural model there, and synthesis uses the copy in ``syn/ram`` that tiles the array onto the
platform's macros. RAM contents are not reset.

``awl_ram_sp`` is one-port: one read or one write per cycle, read data two cycles after the read
(macro read, then an output register). It holds the tag and data arrays.

``awl_ram_2p`` has one read port and one write port, both on ``i_clk``, with a per-bit write mask.
It holds the line buffers, which are written and read in the same cycle at the rates of the R
stream, the bank writes, the forwards and the write-data path.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_rd_en``
     - 1
     - read ``i_rd_addr`` in this cycle
   * - ``i_rd_addr``
     - ``$clog2(DEPTH)``
     - read address
   * - ``o_rd_data``
     - ``WIDTH``
     - read data, valid in the cycle after ``i_rd_en`` and held until the next read
   * - ``i_wr_en``
     - 1
     - write ``i_wr_addr`` in this cycle
   * - ``i_wr_addr``
     - ``$clog2(DEPTH)``
     - write address
   * - ``i_wr_data``
     - ``WIDTH``
     - write data
   * - ``i_wr_mask``
     - ``WIDTH``
     - bits written where the mask bit is 1, the others keep their value

A read and a write of different addresses in one cycle are independent. A read of the address
written in the same cycle returns the contents from before the write, and the new contents are
read from the next cycle on. Addresses must be below ``DEPTH`` whenever the matching enable is
high.

Besides ``DEPTH`` and ``WIDTH``, ``awl_ram_2p`` takes ``ALWAYS_MACROS``. The synthesis wrapper
keeps an array of 4,096 bits or less in flops unless it is set, and the simulation model ignores
it. The line buffers that are split by beat set it, so that they stay in macros.
