===============
Data bank notes
===============

``awl_data`` holds the line data of the slice in four banks, one per value of ``set[1:0]``. Each
bank is one ``awl_ram_sp`` of ``(SETS / 4) << log2(WAYS)`` rows by 576 bits, which is
``(SETS / 4) * WAYS`` rows for the power-of-two way counts we build. A row is one line, 512 data
bits in the low half and the eight 8-bit SECDED check fields above them, word ``w`` at bit
``512 + 8w``. The row of set ``s`` and way ``w`` is ``{s >> 2, w}``.

Around the banks sit the fill buffers, the write-back line store and the response scheduler. The
unit is split into these files:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``awl_data``
     - commit decode, slot read port, line store copy queue, forward queue, error injection
   * - ``awl_data_bank``
     - command queue, SRAM request, read pipeline, merge, per-bank result FIFO
   * - ``awl_data_fill``
     - 16 fill buffers, their readers and their bank writes
   * - ``awl_data_store``
     - 16-line write-back store with byte enables, W read port
   * - ``awl_data_rsp``
     - response arbiter and output line register
   * - ``awl_data_ecc_enc``, ``awl_data_ecc_dec``
     - eight ``awl_secded_enc`` or ``awl_secded_dec`` per line
   * - ``awl_data_pkg``
     - bank command record and the row function

Bank commands
=============

A commit puts at most two commands into the queue of its set's bank, the line store read of a
victim first. The queue is eight entries deep and ``o_bank_q_free`` is its registered free count.
Pushes are never refused, and an assertion fires if one would overflow.

.. list-table::
   :header-rows: 1

   * - Commit field
     - Command
     - SRAM
   * - ``bank_rd_wb``
     - read the way into the line store of entry ``wb``
     - read
   * - ``bank_rd_rsp``
     - read the way and answer ``op.src``/``op.rtag``
     - read
   * - ``bank_wr_full``
     - write the slot data
     - write
   * - ``bank_wr_part``
     - read, merge the slot data by byte enables, write
     - read, then write
   * - ``wb_fwd``
     - answer ``op.src``/``op.rtag`` from the line store of entry ``wb_ref``
     - none

Note that a forward takes a queue slot in the bank of its set like any other command. This is what
bounds the number of forwards waiting for the response port, because commits cannot be refused.
``store_from_slot`` does not use a bank. It goes into a copy queue of ``WB_ENTRIES`` entries, which
cannot overflow because every copy holds a write-back entry.

Bank timing
-----------

The SRAM request (enable, write enable, row, write data) is registered. Write data is registered
raw, with a poison flag per word and the injection flip, and the check bits are encoded between
the register and the macro. This keeps the encoder off the slot read, fill and merge paths. The
queue head is also held in a register. A command issued in cycle ``t`` accesses the SRAM in ``t+1``, and its read data is
decoded in ``t+3``. The bank accepts its next command in ``t+2``, which keeps every access two
cycles apart.

A partial write holds its bank from issue until the merge. The slot data and byte enables are
parked in the write data register, which nothing else uses while the bank is held. In ``t+3`` the
decoded line is merged with them and registered as the write, so the bank is free
again in ``t+5``.

Read results for a response go into a two-line FIFO per bank. A read issues only when the FIFO
has room counting the reads already in the pipeline (a registered count of both), so a stalled response port stops the bank
but never drops a line.

Issue arbitration
-----------------

Shared resources are granted once per cycle by round robin:

- the slot read port, among banks whose head is a write and the line store copy;
- the line store write, among banks whose head is a line store read (the read lands exactly three
  cycles later, and a copy keeps out of landing cycles);
- the forward queue, four entries, among banks whose head is a forward;
- one fill write, among the fill buffers whose bank is idle.

A bank with both a fill write and a ready head alternates between them. On its fill turn the head
waits whenever a fill for the bank is waiting, even if the fill arbiter grants another bank in
that cycle. The head therefore never depends on the fill arbiter, at the cost of an occasional
idle bank cycle while fills are pending.

Slot data is taken in the cycle the slot port is granted, into the SRAM write register, the merge
register or the line store. ``o_slot_release`` is the registered grant, so every slot is released
exactly once, one cycle after its data was taken, and never read again.

Fill buffers
============

There is one buffer per AXI read ID. Beat 0 marks the buffer busy and beat 1 completes it. The
fill command then gives the readers (``reader[0]`` first, in merge order), the way and the error
flag.

- Readers are answered from the buffer, two beats each, with status ERR and zero data when
  ``err`` is set.
- With ``has_way`` and no error, the line is encoded and written into its way. The write waits
  until every command that was in the bank queue when the fill was accepted has issued, which
  covers the victim read of the same way. We count those commands rather than compare rows.
- ``o_fill_closed`` pulses after the bank write is issued. Without a way, or with an error, it
  pulses in the cycle after the command is accepted. Such a command waits for a cycle in which no
  bank write reports its close, so there is only one close per cycle.
- ``o_fill_buf_busy`` stays high until every reader is answered and the bank write is issued.

Line store
==========

The store is held in flops, 16 lines of 512 data bits and 64 byte enables, plus a present bit and
a poison bit per entry. It is read for W and for forwards in the same cycle as it is written, and
W wants its data one cycle after the read, which the two-cycle SRAM cannot give.

- ``wb_alloc`` in a commit clears the present bit of the entry.
- A line store read from a bank stores the corrected line with every byte enable set. A word with
  a double-bit error is stored as read and sets the poison bit.
- A copy stores the slot data, with every byte enable set for a write-through and the slot's
  enables for a write-around.
- ``o_wb_ready`` pulses in the cycle after the line is written.
- A forward waits at the head of the forward queue until its entry is present, then answers with
  status POISON if the poison bit is set and OK otherwise. ``o_fwd_done`` pulses in the cycle
  after the line has been taken into the response register.

Response scheduler
==================

The port is fed from an output register that holds a whole line and sends beat 0 and then beat 1.
A new line is loaded when the register is empty or its beat 1 is accepted, so back-to-back lines
leave no idle cycle. The sources are the four bank result FIFOs, the fill reader picked in the
previous cycle, the head of the forward queue and the misroute error response from ingress, served
by round robin.

ECC and error injection
=======================

Every SRAM read is decoded. Single-bit errors are corrected in the response, the line store and
the merge. A response with an uncorrectable word has status POISON, with the bad word as read.
Every read access that finds a corrected or an uncorrectable word pulses ``o_ecc_corr[b]`` or
``o_ecc_uncorr[b]`` with the line address in ``o_ecc_line[b]``, one cycle after the decode.

A merge writes a word that had a double-bit error back with its fresh check bits XORed with
``SECDED_POISON``, so it keeps decoding as uncorrectable. When the partial write replaces all
eight bytes of that word, the word is written with good check bits, because none of the old data
is left in it.

``i_inj_single`` and ``i_inj_double`` are levels. The next SRAM write (full, merge or fill) gets
bit 0, or bits 0 and 1, of word 0 flipped after encoding, and ``o_inj_done`` pulses in the next
cycle. If several banks write in that cycle, the lowest bank takes it. The request is then ignored
until both levels are low, so one request corrupts one write.

Unit testbench
==============

``dv/unit/data/run.sh`` builds ``awl_data_tb`` with Verilator at two sizes and runs it with
assertions on and random initial state. The testbench plays the tag pipeline, ingress slots, the
trackers and the AXI side, and checks every response, line store beat, slot release, fill close
and ECC event against a behavioural line memory. Memory is updated from the W beats, so write-back
data is also checked when a line is read back from memory later.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - fill rows
     - write misses that install a line in every way of the first 16 sets (all four at the small
       size)
   * - basic
     - full and partial writes, each followed by a read
   * - ECC
     - single error corrected and removed by a merge; double error read as POISON, kept through
       merges into other words, evicted as read and forwarded as POISON; a merge over the whole bad
       word clears it
   * - victim order
     - a miss whose victim read is queued behind five reads, with its fill delivered at once
   * - random
     - reads, writes, merges, read and write misses with and without a way, read errors, merged
       readers, write-through and write-around, forwards, misroute responses. Run once without
       stalls and once with 40% response stalls and all first R beats sent ahead of second beats
   * - rate
     - random read hits over four banks, issued under the ingress rule of two free slots per
       operation in flight, no response stalls, 20,000 cycles after 1,000 of warm-up
   * - reset
     - reset in random traffic, an error response presented in the first cycle after reset, then
       the basic test

Results of ``dv/unit/data/run.sh`` with seeds 1 to 4:

.. list-table::
   :header-rows: 1

   * - Size
     - Tests
     - Response rate (target 0.45)
   * - ``SETS = 2048``, ``WAYS = 16``, ``WB_ENTRIES = 16``
     - 8 passed, 0 failed
     - 0.500 lines per cycle
   * - ``SETS = 4``, ``WAYS = 4``, ``WB_ENTRIES = 4``
     - 8 passed, 0 failed
     - 0.500 lines per cycle

The rate is counted in simulated cycles. We also checked by hand that the testbench fails when the
fill write is let past the victim read, when the poison pattern is left out of the merge, and when
allocation does not clear the present bit of a line store entry. These edits were made on copies
and are not kept.

Open points
===========

- The fill command of a failed read that has a way gets its ``o_fill_closed`` pulse when it is
  accepted, although the tracker closes only when its ``OP_FILL_ERR`` operation commits.
  ``awl_mshr`` must ignore that pulse or use it consistently.
- The slice interface document does not say what a merge does when it replaces every byte of a
  word with a double-bit error. We write it with good check bits, as described above.
