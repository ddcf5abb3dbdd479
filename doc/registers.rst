=============
Register map
=============

The registers sit behind a 32-bit APB4 slave with a 12-bit byte address. Every access takes two
cycles (setup and access) with ``PREADY`` high in the access phase, so there are no wait states.
The C header ``sw/awl_regs.h`` gives the same map to software.

An access gets ``PSLVERR`` and changes nothing when:

- its address is not in the map below;
- it writes a read-only register;
- it writes with ``PSTRB`` other than ``4'b1111``;
- it starts a maintenance command while one is running.

Reads of write-only fields return 0. Access types: RW read-write, RO read-only, W1C write one to
clear, WO write-only (reads as 0).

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
     - [0] ``INIT_DONE`` (RO), [1] ``OCC_INEXACT`` (W1C, sticky)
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
     - same bits as ``IRQ_STATUS``; ``o_irq`` is the OR of status AND enable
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
     - writing 1 to [0] applies the staged entry to partition ``PART_SEL`` in one cycle
   * - 0x040
     - ``MAINT_CMD``
     - RW
     - 0
     - [0] operation (0 clean, 1 invalidate), [1] match (0 address range, 1 partition), [6:2]
       partition, [31] ``START`` (write 1 to start, reads 0)
   * - 0x044
     - ``MAINT_LO_L``
     - RW
     - 0
     - range low byte address [31:0]
   * - 0x048
     - ``MAINT_LO_H``
     - RW
     - 0
     - [15:0] range low byte address [47:32]
   * - 0x04C
     - ``MAINT_HI_L``
     - RW
     - 0
     - range high byte address [31:0]
   * - 0x050
     - ``MAINT_HI_H``
     - RW
     - 0
     - [15:0] range high byte address [47:32]
   * - 0x054
     - ``MAINT_STATUS``
     - RO / W1C
     - 0
     - [0] ``BUSY`` (RO), [1] ``DONE`` (W1C), [2] ``WR_ERR`` (W1C)
   * - 0x060
     - ``ECC_CORR_COUNT``
     - RO
     - 0
     - corrected ECC errors, saturating
   * - 0x064
     - ``ECC_UNCORR_COUNT``
     - RO
     - 0
     - uncorrectable ECC errors, saturating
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
       write, [2] tag parity error on the next tag row write; each bit clears when applied
   * - 0x0C0
     - ``HIT_COUNT``
     - RO
     - 0
     - committed hits, wrapping
   * - 0x0C4
     - ``MISS_COUNT``
     - RO
     - 0
     - committed misses (tracker allocations and non-allocating misses), wrapping
   * - 0x0C8
     - ``EVICT_COUNT``
     - RO
     - 0
     - valid lines evicted or invalidated, wrapping
   * - 0x0CC
     - ``WB_COUNT``
     - RO
     - 0
     - write-back entries allocated, wrapping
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

Notes
=====

- The staged maximum is 16 bits, so the largest quota is 65,535 lines, more than the 32,768 lines
  of the full slice. The reset maximum therefore never limits a partition.
- The log registers keep the latest event. ``VALID`` is cleared by writing 1 to it. A new event
  overwrites the log whether or not ``VALID`` is set.
- The event counters count commits, so an operation returned and replayed counts once.
