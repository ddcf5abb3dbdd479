=============
Register map
=============

The registers sit behind a 32-bit APB4 slave with a 12-bit byte address. Bits 1:0 of the address
are ignored. Every access takes two cycles (setup and access) with ``PREADY`` high in the access
phase, so there are no wait states. The C header ``sw/awl_regs.h`` gives the same map to software,
with an offset, a reset value and a shift and mask for every field.

The port is usable from the first cycle after reset and does not wait for the tag initialization
walk. While ``i_rst_n`` is low, ``PREADY``, ``PSLVERR`` and ``PRDATA`` are low, the first cycle
included. An access phase that began while the block was in reset, or that had not completed when
the reset came, gets one wait state after the reset and then completes as an access set up in the
first cycle after it. A read returns the value after the reset.

A read returns the register value at the setup phase of its access. A write takes effect at the end
of its access phase, so a read right behind it sees the new value.

An access gets ``PSLVERR`` and changes nothing when:

- its address is not in the map below;
- it writes a read-only register;
- it writes with ``PSTRB`` other than ``4'b1111``;
- it sets ``MAINT_CMD.START`` while a maintenance command is running (``MAINT_STATUS.BUSY``).

Reads ignore ``PSTRB`` and ``PPROT``. A refused read returns 0. Reads of write-only fields return 0.
Bits outside the fields read as 0, and writes to them are ignored.
Access types: RW read-write, RO read-only, W1C write one to clear, WO write-only (reads as 0).

Map
===

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x41574C01
     - block identifier and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000005
     - [0] ``MISROUTE_EN``, [2:1] ``STASH_MODE`` (0 off, 1 LLC only, 2 LLC plus hint, 3 reserved
       and read back as written but treated as 2)
   * - 0x008
     - ``ARB_WEIGHT``
     - RW
     - 0x00001224
     - [3:0] RD, [7:4] WB, [11:8] ST, [15:12] MT weights (0 counts as 1)
   * - 0x00C
     - ``STATUS``
     - RO / W1C
     - 0
     - [0] ``INIT_DONE`` (RO, 1 once the tag initialization walk has ended), [1]
       ``OCC_INEXACT`` (W1C, sticky)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``MAINT_DONE``, [1] ``ECC_CORR``, [2] ``ECC_UNCORR``, [3] ``TAG_PARITY``, [4]
       ``AXI_RD``, [5] ``AXI_WR``, [6] ``MISROUTE``, [7] ``HINT_DROP``, [8] ``LOST_DIRTY``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``. ``o_irq`` is the OR of status AND enable, in every cycle
   * - 0x020
     - ``PART_SEL``
     - RW
     - 0
     - [4:0] partition that the staging registers apply to
   * - 0x024
     - ``PART_MASK``
     - RW
     - 0x0000FFFF
     - [15:0] staged way mask
   * - 0x028
     - ``PART_MIN``
     - RW
     - 0
     - [15:0] staged minimum occupancy, lines
   * - 0x02C
     - ``PART_MAX``
     - RW
     - 0x0000FFFF
     - [15:0] staged maximum occupancy, lines
   * - 0x030
     - ``PART_CFG``
     - RW
     - 0
     - [1:0] staged mode (0 off, 1 way mask, 2 way mask plus quota, 3 reserved and treated as 2),
       [2] staged no-allocate
   * - 0x034
     - ``PART_COMMIT``
     - WO
     - 0
     - writing 1 to [0] applies the staged entry to partition ``PART_SEL`` in one cycle. Writing
       0 does nothing
   * - 0x040
     - ``MAINT_CMD``
     - RW
     - 0
     - [0] operation (0 clean, 1 invalidate), [1] match (0 address range, 1 partition), [6:2]
       partition, [31] ``START`` (write 1 to start the command given by the same write, reads 0)
   * - 0x044
     - ``MAINT_LO_L``
     - RW
     - 0
     - range low byte address [31:0]. Bits 5:0 are stored and ignored
   * - 0x048
     - ``MAINT_LO_H``
     - RW
     - 0
     - [15:0] range low byte address [47:32]
   * - 0x04C
     - ``MAINT_HI_L``
     - RW
     - 0
     - range high byte address [31:0]. Bits 5:0 are stored and ignored
   * - 0x050
     - ``MAINT_HI_H``
     - RW
     - 0
     - [15:0] range high byte address [47:32]
   * - 0x054
     - ``MAINT_STATUS``
     - RO / W1C
     - 0
     - [0] ``BUSY`` (RO), [1] ``DONE`` (W1C), [2] ``WR_ERR`` (W1C). A start clears ``DONE``
       and ``WR_ERR``
   * - 0x060
     - ``ECC_CORR_COUNT``
     - RO
     - 0
     - corrected ECC errors, one per data bank and cycle, saturating
   * - 0x064
     - ``ECC_UNCORR_COUNT``
     - RO
     - 0
     - uncorrectable ECC errors, one per data bank and cycle, saturating
   * - 0x068
     - ``TAG_PARITY_COUNT``
     - RO
     - 0
     - tag parity errors, saturating
   * - 0x06C
     - ``AXI_RD_ERR_COUNT``
     - RO
     - 0
     - fills with an RRESP error, saturating
   * - 0x070
     - ``AXI_WR_ERR_COUNT``
     - RO
     - 0
     - B responses with an error, saturating
   * - 0x074
     - ``MISROUTE_COUNT``
     - RO
     - 0
     - misrouted requests, saturating
   * - 0x078
     - ``HINT_DROP_COUNT``
     - RO
     - 0
     - hints dropped on a full queue, saturating
   * - 0x07C
     - ``LOST_DIRTY_COUNT``
     - RO
     - 0
     - dirty lines lost to tag parity errors, saturating
   * - 0x080
     - ``ECC_LOG_L``
     - RO
     - 0
     - line address [31:0] of the latest ECC error
   * - 0x084
     - ``ECC_LOG_H``
     - RO / W1C
     - 0
     - [9:0] line address [41:32], [30] uncorrectable, [31] ``VALID`` (W1C)
   * - 0x088
     - ``TAG_PARITY_LOG``
     - RO / W1C
     - 0
     - [10:0] set, [19:16] way, [31] ``VALID`` (W1C)
   * - 0x090
     - ``AXI_ERR_LOG_L``
     - RO
     - 0
     - line address [31:0] of the latest AXI error
   * - 0x094
     - ``AXI_ERR_LOG_H``
     - RO / W1C
     - 0
     - [9:0] line address [41:32], [30] write, [31] ``VALID`` (W1C)
   * - 0x098
     - ``MISROUTE_LOG_L``
     - RO
     - 0
     - line address [31:0] of the latest misrouted request
   * - 0x09C
     - ``MISROUTE_LOG_H``
     - RO / W1C
     - 0
     - [9:0] line address [41:32], [31] ``VALID`` (W1C)
   * - 0x0A0
     - ``INJECT``
     - RW
     - 0
     - [0] single-bit error on the next data bank write, [1] double-bit error on the next data bank
       write, [2] tag parity error on the next tag row write. Each bit clears when applied
   * - 0x0C0
     - ``HIT_COUNT``
     - RO
     - 0
     - committed core and stash requests that hit, wrapping
   * - 0x0C4
     - ``MISS_COUNT``
     - RO
     - 0
     - committed core and stash requests that did not hit, wrapping
   * - 0x0C8
     - ``EVICT_COUNT``
     - RO
     - 0
     - valid lines evicted or invalidated, by any operation, wrapping. A way dropped for a tag
       parity error is not counted
   * - 0x0CC
     - ``WB_COUNT``
     - RO
     - 0
     - write-back entries allocated, of every kind, wrapping
   * - 0x200 + 4p
     - ``OCC[p]``
     - RO
     - 0
     - [15:0] occupancy of partition p, in lines
   * - 0x400 + 16p
     - ``PART_LIVE_MASK[p]``
     - RO
     - 0x0000FFFF
     - live way mask of partition p
   * - 0x404 + 16p
     - ``PART_LIVE_MIN[p]``
     - RO
     - 0
     - live minimum
   * - 0x408 + 16p
     - ``PART_LIVE_MAX[p]``
     - RO
     - 0x0000FFFF
     - live maximum
   * - 0x40C + 16p
     - ``PART_LIVE_CFG[p]``
     - RO
     - 0
     - live mode and no-allocate, as ``PART_CFG``

Counters and logs
=================

- The error counters are 32 bits wide and stop at 0xFFFFFFFF. The event counters at 0x0C0 to 0x0CC
  wrap.
- The event counters count commits (valid and not returned), so an operation returned and replayed
  counts once. ``HIT_COUNT`` and ``MISS_COUNT`` count requests of the RD, WB and ST classes only,
  and every committed request counts in exactly one of them. A miss is a tracker allocation, a
  read merged into a pending miss, a read answered from the write-back buffer, or a write that
  did not hit (allocating or not). Maintenance and internal operations are counted only in
  ``EVICT_COUNT`` and ``WB_COUNT``.
- The log registers keep the latest event. ``VALID`` is cleared by writing 1 to it, and other bits
  of the write are ignored. A new event overwrites the log whether or not ``VALID`` is set, and an
  event in the cycle of a clear leaves ``VALID`` set.
- Several data banks can report ECC errors in one cycle. Each is counted, and one is logged: the
  lowest bank with an uncorrectable error, else the lowest bank with a corrected one.
- A read error and a write error in the same cycle are both counted. The write error is logged.
- An ``IRQ_STATUS`` bit is set in the cycle after its event. An event in the cycle of a clear of its
  bit leaves the bit set.

Partition staging
=================

The staging registers hold one entry. A write of 1 to ``PART_COMMIT`` copies it, in the cycle after
the access, into the table entry of ``PART_SEL``. The whole entry changes at once, and a read right
behind the commit returns the new live values. A staged mode of 3 reads back as 3 in ``PART_CFG``
and is applied, and read back in ``PART_LIVE_CFG``, as 2. Likewise a ``CTRL.STASH_MODE`` of 3 reads
back as 3 and acts as 2.

``PART_MASK`` and ``PART_LIVE_MASK`` read back all 16 bits as written, also in a build with fewer
than 16 ways, and reset to 0x0000FFFF at every size. Bits at or above ``WAYS`` are stored but
never allow a way (slice interface document, section "Partitions"). We kept the written value so
that a read after a write returns what was written and the register header holds at every size.

The staged maximum is 16 bits, so the largest quota is 65,535 lines, more than the 32,768 lines of
the full slice. The reset maximum therefore never limits a partition.

Error injection
===============

An ``INJECT`` bit stays set until the unit that applies it reports the injection done, and then
clears. A data bank write applies bits 0 and 1 together: bit 1 wins when both are set, and both
clear. A tag row write applies bit 2 alone. When software writes ``INJECT`` in the cycle that an
injection is applied, the bits of that injection still clear, so the write is absorbed into the
injection that was already armed. Software reads ``INJECT`` to see whether an injection is still
pending.

Maintenance
===========

A write to ``MAINT_CMD`` with ``START`` set starts the command given by bits 6:0 of the same write.
The range registers and the command are copied at the start, so software can change them while the
command runs. A command started during the tag initialization walk sets ``BUSY`` at once and is held
until the walk ends. A second start while ``BUSY`` is set is refused with ``PSLVERR``, and
``MAINT_CMD`` keeps its value. A write to ``MAINT_CMD`` without ``START`` only updates the register.

The engine sends one operation per set and way, set 0 way 0 first, to the maintenance slot of the
arbiter. It counts the operations that commit (returned ones are retried by the arbiter and commit
later, in any order). When all ``SETS`` x ``WAYS`` have committed, it records the write-back entries
that are occupied at that commit, including one taken by that commit, and waits until each of them
has been freed at least once. Entries allocated later do not hold it. It then clears ``BUSY``, sets
``DONE`` and ``IRQ_STATUS.MAINT_DONE``, and sets ``WR_ERR`` if a BRESP error was handshaked on the
AXI port from the setup phase of the ``START`` write to the third cycle before the first cycle in
which ``MAINT_STATUS`` shows the completion (as the setup phase of a read). An error reaches the
engine two cycles after its handshake, which is why the window starts before the command. The B of
the last recorded entry always falls inside it, and an error handshaked outside it is not counted.
A reset drops the command.

Completion bound
----------------

We derive the bound from the issue rules of the ingress. The symbols are:

- ``N = SETS x WAYS``, the operations of a walk;
- ``w``, the MT weight, and ``W``, the sum of the four weights of ``ARB_WEIGHT`` (each 0 counted
  as 1);
- ``R = 7``, the cycles from the acceptance of an operation into one of the four maintenance
  entries to the acceptance of the next operation into the same entry, when the operation is picked
  in its first eligible cycle (acceptance, pick, and P0 to P4).

A maintenance entry is eligible from the cycle after its acceptance. From then on at most three
other maintenance entries are picked ahead of it, so the MT class needs at most ``ceil(4 / w)``
turns of the round robin to reach it. Before each of those turns the other three classes take at
most ``W - w`` picks. An entry therefore waits at most ``ceil(4 / w) x (W - w) + 3`` cycles for
its pick, and each of the four entries starts a new operation at least every

``P = R + ceil(4 / w) x (W - w) + 3`` cycles.

The walk commits within

``T_walk <= ceil(N / 4) x P + U + I`` cycles

when no maintenance operation is returned, where ``U`` counts the picks of urgent RD, WB and ST
entries and ``I`` the picks of class IN while the command runs. Both go ahead of the round robin.
Each returned operation adds its wake time and one more period ``P``. The wake event is a tracker
closing (memory read latency plus the fill, about ``L_R + 20`` cycles) or a write-back entry
freeing (memory write latency plus the B, about ``L_W + 2 x WB_ENTRIES`` cycles). After the last
commit, the occupied write-back entries are written within ``L_W + 2 x WB_ENTRIES`` cycles.

The bound does not count cycles in which a maintenance entry is held by a tag bank stall or by the
data bank queue room, or passed by a younger maintenance entry on an idle tag bank. The walk sends
the ways of one set in order, so the four entries normally share a tag bank.

Note that the bound does not assume that the MT class gets ``w`` of every ``W`` picks, because it
does not when ``w`` is above four. The current class keeps the grant only while it has an eligible
entry, and each maintenance entry is busy for ``R - 1`` cycles after its pick. The MT class
therefore loses its turn after four picks, and a turn that comes while all four entries are in the
pipeline is skipped. With no other traffic each entry starts an operation every ``R`` cycles, so a
walk takes about ``N x R / 4`` cycles, 1.75 per operation.

At full size with the reset weights (``W = 9``, ``w = 1``, ``P = 42``) the bound is 344,064 cycles
(0.72 ms at 480 MHz) plus ``U`` and ``I``, and about 57,344 cycles with no other traffic.

The checker of the top-level testbench computes this bound for every command of every test, with
the memory latencies it sees on the AXI port, a count of the RD, WB and ST picks that may have been
urgent, and 16 cycles for the start and the status update. It fails a test in which a read of
``MAINT_STATUS`` shows ``BUSY`` past the bound. The measured times below run from the command write
to the first read that shows completion.

.. list-table::
   :header-rows: 1

   * - Run (``make test``)
     - Bound
     - Measured
   * - small size, every class waiting, ``ARB_WEIGHT`` 0x1111 (``arb_weights``)
     - 376
     - 261 to 271, and 347 for the first walk
   * - small size, every class waiting, ``ARB_WEIGHT`` 0x2112 (``arb_weights``)
     - 312
     - 197 to 205
   * - small size, every class waiting, ``ARB_WEIGHT`` 0x1112 (``arb_weights``)
     - 440
     - 329 to 341
   * - small size, reads past the urgency threshold, ``ARB_WEIGHT`` 0xFFF1, 29 to 42 urgent picks
       per walk (``maint_bound_urgent``)
     - 709 to 722
     - 353 to 399
   * - full size, clean and invalidate by range and by partition, random traffic with 24 requests
       outstanding, reset weights (``maint_bound``)
     - 360,558 to 376,611
     - 150,138 to 151,448
   * - full size, random traffic, ``ARB_WEIGHT`` 0x8224 (``random_traffic_full``, seeds 5 and 6)
     - 147,559 to 151,092
     - 88,893 to 89,283
   * - full size, no other traffic, reset weights (final clean of ``random_traffic_full``)
     - 350,195 and 350,821
     - 57,439 and 57,455

In ``maint_bound_urgent`` the load keeps at most four requests of each class waiting, so the WB and
ST classes seldom take their whole weight of 15, and the walks stay well inside the bound.

Unit testbench
==============

``dv/unit/cfg/run.sh`` builds ``awl_cfg`` with ``awl_part`` behind it in Verilator and drives them
from a C++ test (``dv/unit/cfg/awl_cfg_test.cpp``). ``awl_cfg_harness`` puts both units on flat
ports for it. The test takes every register offset, reset value and field mask from
``sw/awl_regs.h``, so the header is checked against the RTL as well. It plays the APB master, the
maintenance slot of the ingress (at most four operations in flight, each committed after a random
delay, some returned and committed later), the commit record with its write-back entry
allocations and frees, and the error and injection reports of the other units. The build has
assertions on and random initial state, and collects line coverage unless ``COVERAGE=0``. The
seed is ``SEED``, 1 by default.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Parameters
   * - ``small``
     - ``SETS = 16``, ``WAYS = 4``, ``WB_ENTRIES = 4``
   * - ``full``
     - ``SETS = 2048``, ``WAYS = 16``, ``WB_ENTRIES = 16``

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``reset_values``
     - no APB answer and no control output in reset, every register at its reset value from the
       first access after reset, ``STATUS.INIT_DONE`` after the walk
   * - ``stalled_access_after_reset``
     - an access phase begun in reset gets a wait state and then reads ``ID``
   * - ``read_write_masks``
     - ones, zeros and a pattern through every RW register, and WO and W1C registers after a
       write of ones
   * - ``read_only``
     - refused writes to every RO register and to the ``OCC`` and live partition registers
   * - ``strobes``
     - refused writes with partial ``PSTRB`` to ``CTRL``, ``IRQ_ENABLE``, ``PART_COMMIT``,
       ``MAINT_CMD`` and ``INJECT``
   * - ``undecoded``
     - ``PSLVERR`` and zero data at every unmapped address below 0x1000, address bits 1:0 ignored
   * - ``irq_and_w1c``
     - each interrupt source with its enable, clears of its own and other bits, an event in the
       cycle of its clear, and the sticky ``STATUS.OCC_INEXACT``
   * - ``counters_and_logs``
     - error counts and log priority across banks and sources, a log event during its clear, and
       the event counters after 400 random commits, some returned
   * - ``injection``
     - ``INJECT`` bits cleared by their done reports, also in the cycle of a write
   * - ``partition_commit``
     - ``CTRL`` and ``ARB_WEIGHT`` outputs, the reserved stash and partition mode 3, staging and
       ``PART_COMMIT`` into one table entry in one cycle, and occupancy from commits read in ``OCC``
   * - ``maintenance``
     - clean and invalidate by range and by partition: every operation in set and way order, a
       refused second start, completion after every write-back entry occupied at the last commit
       has been freed and within three cycles of it, ``WR_ERR`` from a write error, returned
       operations, a slow ingress and write-back traffic of other requests
   * - ``maintenance_during_init``
     - a command started during the tag initialization walk is held and runs after it
   * - ``reset_mid_command``
     - a reset drops a running command, and the first access after it starts a new one

``make test`` runs both configurations, and ``dv/run_tests.sh unit/cfg`` runs them alone. The
mutant rows of ``awl_cfg`` (``M17`` to ``M20``) run against ``unit/cfg/small`` (Mutation checks).
The results of single tests are not recorded in this note.
