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
     - 16 fill buffers in two copies of ``awl_ram_2p``, their readers and their bank writes
   * - ``awl_data_store``
     - 16-line write-back store in two ``awl_ram_2p`` arrays, W read port, forward line registers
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
queue head is also held in a register. A read issued in cycle ``t`` accesses the SRAM in ``t+1``,
and its data is decoded in ``t+3``. The bank accepts its next command in ``t+2``, which keeps
every access two cycles apart.

A full write, a partial write and a fill write take their line from a buffer RAM, which answers
one cycle after it is read. The bank therefore grants the buffer read in one cycle (the grant) and
loads its SRAM request from the buffer output in the next (the load). A grant pops the head, or
marks the fill write done, and puts the command into a load register, which reserves the bank for
the next cycle. A write raises ``o_wr_now`` at its grant, so an injection is reported done as
early as when writes issued in that cycle, and the flip waits in the load register until the load.

A bank can grant a buffer read when it is idle, or in the cycle of an SRAM access (``gap_r``) when
no merge is pending and no load is waiting. Reads issue only when the bank is idle. The grant of
the next write therefore falls in the gap of the previous access, and busy banks keep their
two-cycle spacing.

.. list-table::
   :header-rows: 1

   * - Case
     - ``t``
     - ``t+1``
     - ``t+2``
     - ``t+3``
   * - full write, idle bank
     - slot read granted, head popped
     - load from the slot data
     - SRAM write
     - next issue
   * - read, then full write
     - read issued
     - SRAM read, slot read granted
     - load
     - SRAM write
   * - fill write
     - grant, copy B read
     - load from copy B
     - SRAM write
     - next issue

A partial write holds its bank from its load until the merge. The slot data and byte enables are
loaded into the write data register, which nothing else uses while the bank is held. With the load
in ``t``, the SRAM is read in ``t+1``, the decoded line is merged in ``t+3`` and written in
``t+4``, and the bank is free again in ``t+5``. In a busy bank the grant uses the gap of the
previous access, so a partial write costs no more cycles than before the buffers moved into RAM.
An idle bank takes one more cycle for a write from a buffer, and a read hit queued behind it waits
one cycle longer.

The order rules hold across the grant. A victim read issued in ``t`` reaches the SRAM in ``t+1``.
The fill into the same way is granted in ``t+1`` at the earliest and written in ``t+3``, and it
still waits for the pops of every command that was queued ahead of it.

Read results for a response go into a two-line FIFO per bank. A read issues only when the FIFO
has room counting the reads already in the pipeline (a registered count of both), so a stalled response port stops the bank
but never drops a line.

Issue arbitration
-----------------

Shared resources are granted once per cycle by round robin:

- the slot read port, among banks in a grant cycle whose head is a write and the line store
  copy;
- the line store write, among banks whose head is a line store read (the read lands exactly three
  cycles later, and a copy keeps out of landing cycles);
- the forward queue, four entries, among banks whose head is a forward;
- one fill write, among the fill buffers whose bank is idle.

A bank with both a fill write and a ready head alternates between them (``prefer_fill_r``). On its
fill turn the head waits whenever a fill for the bank is waiting, even if the fill arbiter grants
another bank in that cycle. The head therefore never depends on the fill arbiter, at the cost of
an occasional idle bank cycle while fills are pending. In a gap cycle only a write can go, so a
fill is granted there even on the head's turn when the head is a read.

A fill buffer is ready for its bank write when its command is registered, its write is pending and
no command queued ahead of it is left. The ready flag of each buffer and the waiting flag of each
bank are registered from the next buffer state (accept, queue count, pops and write grant of the
cycle), so they hold the same values as flags formed from the buffer state but leave flops. The
age compare is therefore off the path from the bank head through the slot pick to the read
address of the ``awl_ingress`` macros, which failed the full-size timing. An assertion in
``awl_data_fill`` checks the registered flags against the buffer state in every cycle.

The slot read is a request (``o_slot_rd_valid``) in the grant cycle, and the line comes from
``awl_ingress`` in the next cycle, where it is taken into the SRAM write register, the merge
register or the line store. ``o_slot_release`` is the registered grant, so every slot is released
exactly once, in the cycle its data is taken, and never read again.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Slot port
     - Banks and line store
   * - ``t``
     - WB slot 2 read for bank 1 (partial write)
     - bank 1 in its gap
   * - ``t+1``
     - ST slot 4 read for the line store copy
     - bank 1 loads slot 2 data and byte enables, WB slot 2 released
   * - ``t+2``
     - WB slot 6 read for bank 3 (full write)
     - ST slot 4 line written into the line store, ST slot 4 released
   * - ``t+3``
     -
     - bank 3 loads slot 6, WB slot 6 released

A copy writes the line store in the cycle after its grant. Each bank reports ``o_store_next``
when a line store read will land in the next cycle, and a copy is never granted while any bank
reports it, so a copy write never meets a landing.

Fill buffers
============

There is one buffer per AXI read ID. Beat 0 marks the buffer busy and beat 1 completes it. The
fill command then gives the readers (``reader[0]`` first, in merge order), the way and the error
flag. It can be accepted in the cycle of beat 1.

The lines are held in two copies, each one ``awl_ram_2p`` of 16 x 256 per beat, row = read ID.
Every R beat is written into the RAM of its beat in both copies in the cycle it arrives. A single
16 x 512 RAM per copy with the beat as a write mask would work the same, but the beat flop would
drive a thousand mask pins, which failed timing by 47 ns in the full-size synthesis. Copy R is read
only by the reader pick and copy B only by the fill write arbiter, so each user has its own read
port and neither waits for the other. The error flags, readers, rows and counts stay in flops.

- The pick registers ``pick_buf_r`` and reads copy R in the same cycle, so the line is on the
  copy's output when ``o_rd_valid`` rises. Copy R is not read again until the reader is taken,
  and the wrapper holds its output until the next read, so a stalled response port keeps the line.
  After a take in ``T`` the next pick is in ``T+1`` and its line is valid in ``T+2``, which keeps
  up with a busy response port.
- The fill write arbiter reads copy B at its grant, and the bank loads the line from the copy's
  output in the next cycle.
- Picks and grants need the registered command flag, so they come at least one cycle after the
  command is accepted, and a copy is never read at a row that an R beat writes in the same cycle.
  A buffer is written again only after it has drained, which is after its last pick and its grant.

- Readers are answered from the buffer, two beats each, with status ERR and zero data when
  ``err`` is set.
- With ``has_way`` and no error, the line is encoded and written into its way. The write waits
  until every command that was in the bank queue when the fill was accepted has issued, which
  covers the victim read of the same way. We count those commands rather than compare rows.
- ``o_fill_closed`` pulses in the cycle after the bank write is granted. Without a way, or with an
  error, it pulses in the cycle after the command is accepted. Such a command waits for a cycle in
  which no bank write is granted, so there is only one close per cycle.
- ``o_fill_buf_busy`` stays high until every reader is answered and the bank write is granted.

Line store
==========

The store holds one line per write-back entry in two ``awl_ram_2p`` arrays of ``WB_ENTRIES`` rows
by 288 bits, one for beat 0 and one for beat 1. A row is the beat's 256 data bits with its 32 byte
enables above them. The present and poison bits of every entry are flops, and they gate every
read, so RAM contents are never used before they are written.

- ``wb_alloc`` in a commit clears the present bit of the entry.
- Every write is a whole line into both arrays with the whole mask set, at most one per cycle. A
  line store read from a bank stores the corrected line with every byte enable set. A word with a
  double-bit error is stored as read and sets the poison bit. A copy stores the slot line, with
  every byte enable set for a write-through and the slot's enables for a write-around.
- The present bit is set by the write and ``o_wb_ready`` pulses in the cycle after it, so AW, W
  and forwards never read an entry in the cycle it is written.
- W asks for beat ``b`` of entry ``e`` in ``t`` and reads array ``b`` only. The beat is on the
  array output in ``t+1``, which is when ``awl_axi`` takes it. W reads alternate between the
  arrays, so W uses at most one array per cycle.

Forwards
--------

A forward leaves the forward queue for one of two 512-bit forward line registers, which are kept
in queue order. The queue head moves into the free register once its entry is present, and the
poison bit is taken at that point. In the same cycle, and in later cycles for the beats still
missing, each array that W does not use reads a beat for the oldest register that needs it. A beat
is captured from the array output in the cycle after its read, before W can read that array again.

The oldest register is offered to the response scheduler as soon as its last beat is on an array
output, with that beat passed straight from the array, so a forward does not wait for the capture.
``o_fwd_done`` pulses in the cycle after the take. The forward count of the entry is decremented
by ``o_fwd_done``, so the entry cannot be freed and written again while a register holds it.

.. list-table::
   :header-rows: 1

   * - Case
     - Forward valid, counted from the first cycle of the present bit
   * - W idle
     - one cycle later, both beats read in the first cycle
   * - W reading
     - two cycles later, one beat per cycle from the array that W leaves free
   * - before the move to RAM
     - in the first cycle

With W reading in every cycle each line takes two fetch cycles, and the second register fetches
while the first waits for the response port, so forwards are still taken at one line every two
cycles. A forwarded read therefore answers one or two cycles later than before, which is far
inside the response bounds of the checker (20,000 cycles in simulation). The bound of the formal
``progress`` task is set by a read miss, which is slower than a forward.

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

``dv/unit/data/run.sh`` builds two tops with Verilator, ``awl_data_tb`` and
``awl_ingress_wdata_tb``, in the nine configurations below (``--configs`` lists them), and runs
them with assertions on and random initial state. ``awl_data_tb`` plays the tag pipeline, ingress
slots, the trackers and the AXI side, and checks every response, line store beat, slot release,
fill close and ECC event against a behavioural line memory. Memory is updated from the W beats,
so write-back data is also checked when a line is read back from memory later. The slot line is
driven in the cycle after its read and random data in every other cycle, and every release must
name the slot read in the cycle before.

Fill closes are checked for their cycle as well. The testbench recovers the pops of each bank from
``o_bank_q_free`` and the commands that it pushed, and it notes for every fill command the number
of commands queued in its bank at the accept (eight minus the free count). A close without a
bank write must come in the cycle after its accept. A close with a bank write must wait until all
of those commands have left, and it must not come before the second cycle after the later of the
accept and the last of their pops, which is where a write granted at the earliest closes. A pop
count of more than one per cycle, or a negative one, also fails.

The configurations are:

.. list-table::
   :header-rows: 1

   * - Configuration
     - Top
     - Parameters and RAM wrapper
   * - ``full``
     - ``awl_data_tb``
     - ``SETS = 2048``, ``WAYS = 16``, ``WB_ENTRIES = 16``, behavioural ``awl_ram_2p``
   * - ``small``
     - ``awl_data_tb``
     - ``SETS = 4``, ``WAYS = 4``, ``WB_ENTRIES = 4``, behavioural ``awl_ram_2p``
   * - ``small_macro``
     - ``awl_data_tb``
     - as ``small``, with the synthesis copy of ``awl_ram_2p`` on the macro models, which return
       random data after a cycle without a read
   * - ``wdata``
     - ``awl_ingress_wdata_tb``
     - ``SLOTS = 8``, behavioural ``awl_ram_2p``
   * - ``wdata_macro``
     - ``awl_ingress_wdata_tb``
     - as ``wdata``, with the synthesis copy of ``awl_ram_2p``
   * - ``wdata_one``
     - ``awl_ingress_wdata_tb``
     - ``SLOTS = 1``, behavioural ``awl_ram_2p`` of two rows, whose second row is never used
   * - ``wdata_one_macro``
     - ``awl_ingress_wdata_tb``
     - as ``wdata_one``, with the synthesis copy of ``awl_ram_2p``
   * - ``wdata_two``
     - ``awl_ingress_wdata_tb``
     - ``SLOTS = 2``, behavioural ``awl_ram_2p``
   * - ``wdata_two_macro``
     - ``awl_ingress_wdata_tb``
     - as ``wdata_two``, with the synthesis copy of ``awl_ram_2p``

The one-slot class is the smallest that the slice interface allows for ``WB_CREDITS`` and
``ST_CREDITS``, and it is the only size at which the RAM has more rows than the class has slots.
Coverage is not collected in the four macro configurations.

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
   * - fill hold
     - 12 read misses, some with a merged reader, while the response port is ready in two
       cycles of every ten, so that picked fill lines wait on copy R while other R beats land.
       Fails unless some fill reader waited four cycles or more
   * - fill beat 1
     - four read misses, each alone, whose fill command is accepted in the cycle of its beat 1,
       then a read of the filled way. Fails unless such a command was seen
   * - fill pops
     - a read miss in way 0 of one set of each bank behind 0 to 6 reads of that bank, with and
       without a dirty victim, at AXI latencies of 0 to 7 cycles, each followed by a read of the
       filled way. Fails unless some fill command was accepted in the cycle in which its bank
       popped its last queued command, some in a cycle in which its bank popped with more left,
       and some fill write had one command ahead of it when that command left. It also fails
       unless some fill write was granted in the cycle after its accept and some in the cycle
       after the last command ahead of it left, which a ready flag one cycle late never allows.
       The bank has no other work here, so each of the 112 closes must come exactly in its
       earliest cycle
   * - fill pairs
     - 64 pairs of read misses to one bank (two ways of one set at the small size, two sets of the
       bank at full size), behind 0 to 2 reads of the bank. Every second pair is followed by four
       full and partial writes to a third way of the bank, so that the bank head is often a write
       while a fill is ready. Then both filled ways and the written way are read. Fails unless the
       fill writes of two buffers of one bank became ready in consecutive cycles
   * - random
     - reads, writes, merges, read and write misses with and without a way, read errors, merged
       readers, write-through and write-around, forwards, misroute responses. Run once without
       stalls and once with 40% response stalls and all first R beats sent ahead of second beats
   * - rate
     - random read hits over four banks, issued under the ingress rule of two free slots per
       operation in flight, no response stalls, 20,000 cycles after 1,000 of warm-up
   * - line store meetings
     - 6,000 cycles of dirty victims, write-throughs, write-arounds and forwards only, with W
       reading in every cycle (ready entries are read again when W has nothing new). Fails unless
       some cycle had a W read, a bank landing and a forward fetch together, some copy was queued
       in the cycle before a landing, and some fetch started under a W read
   * - forwards under W
     - one dirty victim per write-back entry, held ready while W reads them again in every cycle,
       then eight forwards per entry. The forward lines must fill the response port, one line
       every two cycles with no idle cycle, and W must read in every one of those cycles
   * - reset
     - reset in random traffic, an error response presented in the first cycle after reset, then
       the basic test
   * - reset with fills
     - random traffic cut by a reset of one cycle, taken at the first edge at which a fill bank
       write is still due, then a write miss into every way and a read of every way. It repeats,
       up to 40 times, until three resets have come with a fill write due and three in the cycle
       in which a fill write became ready, and fails unless both were seen. A fill write left over
       from before the reset shows up as a close that no tracker owes or as wrong read data
   * - full and partial turns (``wdata`` configurations)
     - a partial write, two full-line writes and a partial write on every slot in turn, each
       pushed into an empty queue with its beat 0 in the same cycle, then rounds of one write per
       slot pushed while beats are held, so that every write after the first waits behind another,
       then full-line writes whose beats follow some cycles after the push. Full-line writes carry
       byte enables that are not all set, and every line must read back with all of them set.
       Fails unless each of these was seen: a full-line write to a slot last used by a partial
       one, the reverse, a full-line beat 0 into an empty queue, and a full-line write pushed
       behind waiting writes. A class of one slot never has two writes waiting, so at one slot
       the last of these checks is skipped and the skip is printed with its reason
   * - slot reads (``wdata`` configurations)
     - 20,000 cycles of random writes and slot reads, full-line and partial, with reads in cycles
       in which a beat lands in another slot. Each line is checked in the cycle after its read and
       in every cycle until the next read. Fails unless some read, and some partial read, fell in
       a cycle with a beat, and some write was pushed into a slot in the cycle after its read,
       which rewrites the row while the port still shows its line. At one slot no beat can land
       while the slot is read, so the first two checks are skipped and the skip is printed

Results of ``dv/unit/data/run.sh`` with seed 1:

.. list-table::
   :header-rows: 1

   * - Configuration
     - Tests
     - Response rate (target 0.45)
   * - ``full``
     - 15 passed, 0 failed
     - 0.500 lines per cycle
   * - ``small``
     - 15 passed, 0 failed
     - 0.500 lines per cycle
   * - ``small_macro``
     - 15 passed, 0 failed
     - 0.500 lines per cycle
   * - ``wdata``
     - 2 passed, 0 failed
     -
   * - ``wdata_macro``
     - 2 passed, 0 failed
     -
   * - ``wdata_one``
     - 2 passed, 0 failed, 3 checks skipped
     -
   * - ``wdata_one_macro``
     - 2 passed, 0 failed, 3 checks skipped
     -
   * - ``wdata_two``
     - 2 passed, 0 failed
     -
   * - ``wdata_two_macro``
     - 2 passed, 0 failed
     -

The skipped checks at one slot are the full-line write behind waiting writes and the two reads in
a cycle with a beat (section "Unit testbench" above). The six ``wdata`` rows are from
``COVERAGE=0 JOBS=2 dv/run_tests.sh`` with those six configurations, after the one-slot and
two-slot configurations were added. At one slot the random test made 3,366 reads, and 1,338
writes went into the slot in the cycle after its read.

With the fill close time check, all nine configurations were run again with seed 1 and coverage
(``JOBS=2 dv/run_tests.sh unit/data``) and gave the counts and rates of the table. In ``full``,
``small`` and ``small_macro`` the fill pops test checked its 112 closes against their earliest
cycle. The runs with other seeds below were made before that check and were not repeated.

With ``SEED=2`` the ``small`` configuration passed its 15 tests (0.500 lines per cycle) and
``wdata`` its two. The four one-slot and two-slot configurations also passed with ``SEED=2`` and
``SEED=3``, with the same three skips at one slot. Seed 4 in these four, seeds 3 and 4 in the
five older configurations, and seed 2 in ``full``, ``small_macro`` and ``wdata_macro`` were not
run.

With the buffers in RAM, and before the reservation change of finding P3 of the design review,
the top-level performance tests of ``make test`` (seed 1) measured 0.500 lines per cycle on the
response channel in ``perf_read_hits`` (target 0.45) and 0.485 lines per cycle on AXI R in
``perf_stream_miss`` (target 0.40). In ``perf_isolation`` partition B kept its solo hit rate
(ratio 1.0003, target 0.95). The current figures, 0.500, 0.444 and 1.0000 from the last
``make test``, are in the README (Measured results).

The rate is counted in simulated cycles. We also checked by hand that the testbench fails when the
fill write is let past the victim read, when the poison pattern is left out of the merge, and when
allocation does not clear the present bit of a line store entry. For the line store in RAM we
checked the same way that it fails when a forward fetch ignores the array that W uses (assertion),
when a fetched beat is captured into the oldest register instead of its own (forward data
mismatch), and when W data is always taken from array 0 (W data mismatch). These edits were made
on copies and are not kept. In the same way, a copy of the synthesis wrapper without its read hold fails
the "fill hold" test and three others in ``small_macro``, and fails ``wdata_macro``.

Planted faults
--------------

The faults below are deliberate test bugs. Each was applied by hand to a copy of the RTL, never
to the working tree or to a switch in the product, and ``dv/unit/data/run.sh`` was run on the copy
with seed 1 and without coverage. They check the tests of the registered fill flags, the
full-line byte enables, the slot release and the one-slot write-data buffer. A copy was first run
with assertions on. Where an assertion gave the first error, or the fault needed the watchdog, it
was also built with ``--no-assert`` to see what the model checks find alone. A catch is an
assertion, a model check or the cycle limit of a wait in the testbench (``wait_quiet``, which
fails with "no quiet point"). No copy failed to build and none ran into a wall-clock time-out. The
copies are not kept.

.. list-table::
   :header-rows: 1

   * - Fault in the copy
     - Configuration
     - First error, assertions on
     - Assertions off
   * - ``awl_ingress_wdata`` stores every beat with the byte enables of the port, so a full-line
       write keeps the enables that it carries
     - ``wdata``
     - full and partial turns, model check (slot line byte enables) on the first full-line
       read, cycle 11. The slot read test also failed
     - not run
   * - ``awl_data_fill`` registers the ready and waiting flags from the current buffer state
       instead of the next, so every fill write is ready one cycle late
     - ``small``
     - ECC, assertion ``p_ready_registered``
     - fill pops, model check (no fill write granted in the cycle after its accept, nor after
       the last command ahead left). The data stays right, and before these two checks were
       added this copy passed all 15 tests
   * - ``awl_data`` raises ``o_slot_release`` in the cycle of the slot read request, one cycle
       before the line is taken
     - ``small``
     - fill rows, model check (release of a slot not read in the cycle before) at cycle 6,
       then ``p_slot_not_owed_twice``
     - not run
   * - ``awl_data_fill`` counts the commands ahead of a fill without the pop of its accept
       cycle, so the fill waits for one command too many
     - ``small``
     - fill pops, cycle limit (no quiet point after 4,000 cycles, one tracker left open) at
       cycle 5,396. ``p_ready_registered`` fired much later
     - fill pops, the same cycle limit
   * - ``awl_ingress_wdata`` reads the last RAM row instead of the row of the slot whenever the
       RAM has more rows than the class has slots (``read_index`` set to ``INDEX_W'(ROWS - 1)``
       when ``SLOTS != ROWS``), so a one-slot class reads its unused second row. The fault only
       matters at one slot
     - ``wdata_one``, ``wdata_one_macro``
     - full and partial turns, model check (slot line data, then slot line byte enables) on the
       first read, cycle 8. The slot read test also failed in both configurations. No assertion
       fired. ``wdata`` and ``wdata_two`` passed on the same copy
     - not run

Fill flag and bank load faults
------------------------------

The ready and waiting flags of ``awl_data_fill`` (``ready_r``, ``wait_r``) are registered from the
next buffer state. A fault that moved one of them by a cycle was seen only by
``p_ready_registered``, so we planted the faults below. They are deliberate test faults, each
applied to a copy of the RTL, never to the working tree or as a switch in the product,
and the copies are not kept. Each copy ran the ``small`` configuration with seed 1 and without
coverage, three times: with assertions on and with assertions off on the testbench before the
close time check (section "Unit testbench"), and with assertions off on the testbench with it.
"Caught before" gives the first assertion of the first run and the first failing test and check
of the second, and "caught after" those of the third. With assertions on, the simulation stops at
the first assertion. Line numbers are those of the RTL of this release.

Two of these faults cannot be seen at the ports. In the load cycle of a fill write, which is the
cycle after its grant, ``load_r`` of the bank is set, so ``o_fill_ok`` is low and no fill write of
the bank can be granted. The head cannot issue either, because a slot write needs ``grant_ok``
and a read or line store read needs ``idle``, and a forward does not look at the flags. The grant
has also cleared ``prefer_fill_r``. The ready and waiting flags of that bank and
``prefer_fill_r`` are therefore not used in the load cycle. None of them feeds the buffer state or
the queue, so the next cycle is the same with or without the fault. F1 changes the flags only in
that cycle, and F4 changes ``prefer_fill_r`` only in that cycle. Both are equivalent at the ports,
and we leave ``p_ready_registered`` as the only check of F1. Nothing checks F4. This follows from
the RTL and agrees with the runs below, but it was not proved with eqy.

F2 and F3 delay a fill write by one cycle and leave every line right. Their only effect at the
ports is a close one cycle late, and with assertions off they passed all 15 tests before the
close time check.

.. list-table::
   :header-rows: 1

   * - Fault
     - Line
     - Old text
     - New text
     - Caught before
     - Caught after
   * - F1, ready and waiting flags also high in the load cycle
     - ``awl_data_fill.sv`` 116
     - ``cmd_valid_r[buffer] && wr_pend_r[buffer] && !wr_gnt[buffer] &&``
     - ``cmd_valid_r[buffer] && wr_pend_r[buffer] &&``
     - ``p_ready_registered`` in ECC. Assertions off: not caught
     - not caught, equivalent at the ports
   * - F2, ready one cycle late after the last pop ahead
     - ``awl_data_fill.sv`` 118
     - ``(older_r[buffer] == BANK_Q_CNT_W'(1) && i_bank_pop[bank_r[buffer]]));``
     - ``(older_r[buffer] == BANK_Q_CNT_W'(1) && 1'b0));``
     - ``p_ready_registered`` in victim order. Assertions off: not caught
     - fill pops, close one cycle late
   * - F3, ready one cycle late when accepted in the cycle of the last pop
     - ``awl_data_fill.sv`` 111
     - ``(i_bank_count[accept_bank] == BANK_Q_CNT_W'(i_bank_pop[accept_bank]));``
     - ``(i_bank_count[accept_bank] == '0);``
     - ``p_ready_registered`` in fill pops. Assertions off: not caught
     - fill pops, close one cycle late
   * - F4, ``prefer_fill_r`` cleared in the load cycle instead of at the grant
     - ``awl_data_bank.sv`` 358
     - ``if (i_fill_gnt) begin``
     - ``if (load_fill_r) begin``
     - not caught, with assertions on or off
     - not caught, equivalent at the ports
   * - F5, waiting flag not raised by a fill that is ready at its accept
     - ``awl_data_fill.sv`` 113
     - ``wait_nxt[accept_bank] = 1'b1;``
     - ``wait_nxt[accept_bank] = 1'b0;``
     - ``p_fill_wait`` in ECC. Assertions off: random without stalls, response data
     - the same
   * - F6, beats of copy B swapped
     - ``awl_data_fill.sv`` 194
     - ``.o_rd_data(o_wr_data[beat*BEAT_W+:BEAT_W]),``
     - ``.o_rd_data(o_wr_data[(BEATS-1-beat)*BEAT_W+:BEAT_W]),``
     - no assertion. Assertions off: victim order, response data, and 9 other tests
     - the same
   * - F7, copy B read at the buffer of the reader pick
     - ``awl_data_fill.sv`` 193
     - ``.i_rd_addr(wr_idx),``
     - ``.i_rd_addr(rd_idx),``
     - no assertion. Assertions off: fill hold, response data, and 7 other tests
     - the same
   * - F8, bank write row of the picked reader's buffer
     - ``awl_data_fill.sv`` 157
     - ``assign o_wr_row  = row_r[wr_idx];``
     - ``assign o_wr_row  = row_r[pick_buf_r];``
     - no assertion. Assertions off: fill hold, W data, and 9 other tests
     - the same
   * - F9, fill loaded at the row of the queue head
     - ``awl_data_bank.sv`` 268
     - ``load_cmd_nxt.row = i_fill_row;``
     - ``load_cmd_nxt.row = head.row;``
     - no assertion. Assertions off: fill hold, response data, and 9 other tests
     - the same
   * - F10, commands ahead counted down by the pops of the bank of the presented command
     - ``awl_data_fill.sv`` 304
     - ``if (older_r[buffer] != '0 && i_bank_pop[bank_r[buffer]]) begin``
     - ``if (older_r[buffer] != '0 && i_bank_pop[accept_bank]) begin``
     - ``p_ready_registered`` in random without stalls. Assertions off: random with stalls only, W data at cycle 39,509
     - random with stalls only, close with commands ahead still queued at cycle 38,465
   * - F11, fill ready with two commands ahead when one of them pops
     - ``awl_data_fill.sv`` 117
     - ``((older_r[buffer] == '0) ||``
     - ``((older_r[buffer] == '0) || (older_r[buffer] == BANK_Q_CNT_W'(2) &&
       i_bank_pop[bank_r[buffer]]) ||``
     - ``p_ready_registered`` in victim order. Assertions off: fill pops, W data, and random with stalls
     - victim order, close with a command ahead still queued, then fill pops and both random
       tests

With the close time check the unchanged RTL passes its 15 tests in ``small``, and all 112 closes
of the fill pops test come in their earliest cycle.

Line buffers in RAM
===================

At 256 sets synthesis put the fill buffers, the line store and the two write-data buffers of
``awl_ingress`` in flops behind 16-way and 8-way line muxes, about 176,000 cells together. Every
array of more than 4,096 bits must sit in a RAM wrapper, so they move into ``awl_ram_2p`` (slice
interface, section "RAM wrappers"). The wrapper gives read data in the cycle after the read
enable, holds it until the next read of the same wrapper, and returns the old contents on a read
of the address written in the same cycle.

The fill buffers (section "Fill buffers" above), the line store (section "Line store" above and
the subsection below) and the write-data buffers (ingress unit note, section "Write data in RAM")
are built this way, with the grant and load cycle of section "Bank timing" and the slot read port
of section "Issue arbitration". ``awl_data_store`` holds the line store in two ``awl_ram_2p``
arrays.

The slice ports, the poison, forwarding, write-back and reset rules, and the order of bank
accesses do not change. Fill readers, bank writes, W and the response port keep their rates. Bank
writes from a buffer take one more cycle of latency when their bank was idle, and nothing else
gets slower.

Organisation
------------

.. list-table::
   :header-rows: 1

   * - Buffer
     - Arrays
     - Row
     - Write port
     - Read port
   * - fill buffers (``awl_data_fill``)
     - two copies, copy R and copy B, each of two 16 x 256 arrays, beat 0 and beat 1
     - one beat, row = read ID
     - one R beat per cycle, into its beat's array of both copies
     - copy R: fill reader; copy B: fill bank write
   * - line store (``awl_data_store``)
     - two arrays of 16 x 288, beat 0 and beat 1
     - one beat, 256 data bits and 32 byte enables, row = write-back entry
     - one line per cycle into both arrays (bank landing or slot copy)
     - W, and forwards in the cycles W leaves free
   * - write data (``awl_ingress_wdata``, WB and ST)
     - two 8 x 288 arrays per class, beat 0 and beat 1
     - one beat (data, then byte enables), row = slot
     - one write-data beat per cycle, into its beat's array
     - slot read, one line per cycle
   * - tracker payload (``awl_mshr_trk``)
     - two arrays of ``TRACKERS`` rows, ``u_fields`` (58 bits) and ``u_readers`` (56 bits)
     - one tracker: line, set, way and way flag in ``u_fields``, four readers in ``u_readers``,
       row = tracker
     - an allocation (fields row and every reader slot) or a merge (one reader slot, masked) per
       cycle
     - the fill command, one tracker per cycle

On ``fakeregfile_32x46`` this is 12 macros per fill copy, 7 per line store array and 14 per
write-data buffer, 66 macros in all. If the wrapper tiles onto ``fakeregfile_64x64`` instead it is
8, 5 and 10, 46 in all. The choice is the wrapper's. The tracker payload at 64 trackers takes one
``fakeregfile_64x64`` macro per array, two in all. The tracker unit note gives the reasons for the
split between the payload RAMs and the tracker flops.

The present and poison bits of the line store, the error flags, readers and rows of the fill
buffers, and the full-line flags of the write-data slots stay in flops. The line store and fill
buffer flags are read in parallel or next to every read of the data, and they gate every read, so
uninitialised RAM contents are never used. The full-line flag of a slot is applied to its byte enables as each
beat is written (ingress unit note, section "Write data in RAM").

The fill buffers are duplicated rather than shared because both of their users need a whole line.
On one read port, streaming misses at 0.40 lines per cycle would need 0.80 line reads per cycle,
and each user would need a 512-bit staging register to survive the other's reads. Two copies give
each user its own port, whose output holds until that user reads again.

Line store
----------

Every line store write is a whole line and writes both arrays, with every mask bit set. A bank
landing writes in its landing cycle as now. A slot copy is granted the slot port in ``t`` and
writes the line store in ``t+1``, so a copy is never granted in the cycle before a landing, and
its write never falls in a landing cycle. Each bank reports ``o_store_next``, a line store read in
the stage before its landing, and ``copy_go`` requires it to be clear in every bank. There is still
one line store write per cycle. The present bit and ``o_wb_ready`` of a copy follow its write in
``t+1``, not its grant.

W reads are unchanged at the ports. ``awl_axi`` asks for beat ``b`` of entry ``e`` in ``t`` and
takes the data in ``t+1``. The read goes to array ``b`` only. W reads alternate between the arrays,
because ``ls_beat_r`` flips on every read, so in each cycle W uses at most one array.

A forward now fetches its line before it can be taken. Two forward line registers of 512 bits are
kept in forward queue order. When a register is free and the next queued forward has its entry
present, the fetch reads each beat from whichever array W does not use in that cycle, both in one
cycle when W is idle. Each beat is captured from the array output in the next cycle, before W can
read that array again. The poison bit is taken at the start of the fetch. A forward is valid to the
response scheduler when its last beat is on an array output, which is passed straight to the
scheduler, and ``o_fwd_done`` still pulses in the cycle after the take. With W reading every cycle a fetch takes two cycles, and the second register fetches
while the first waits, so forwards can still be taken one line every two cycles.

.. list-table::
   :header-rows: 1

   * - Cycle
     - W
     - array 0
     - array 1
     - write port
   * - t
     - beat 0 of entry 2 requested
     - read entry 2 (W)
     - read entry 6 (forward, beat 1)
     - victim line of entry 9 lands
   * - t+1
     - beat 0 of entry 2 taken, beat 1 requested
     - read entry 6 (forward, beat 0)
     - read entry 2 (W)
     - slot copy into entry 11
   * - t+2
     - beat 1 taken, forward of entry 6 valid
     - (idle)
     - (idle)
     -

Entry 6 may be the entry that W is reading, because forwards and W both read data that is
already present. A read never meets a write of the same entry: W reads an entry only after its AW,
which follows ``o_wb_ready``, and a forward only after the present bit, which is set in the cycle
after the write. Both are checked by assertions. The forward count of the entry is decremented by
``o_fwd_done`` as now, so the entry cannot be freed and rewritten between a fetch and its take.

Other arrays
------------

No other array of the slice is above 4,096 bits. The largest ones, at full size:

.. list-table::
   :header-rows: 1

   * - Array
     - Bits
     - Stays in flops because
   * - bank command queue, per bank
     - 8 x 83 = 664
     - small, and the head and the next entry are read every cycle with a push bypass
   * - bank read result FIFO, per bank
     - 2 x 527 = 1,054
     - small, and all four heads feed the response scheduler in parallel every cycle
   * - forward queue and line store copy queue
     - 72 and 192
     - small
   * - tracker lines (``awl_mshr_trk``)
     - 64 x 42 = 2,688
     - compared with the lookup line every cycle
   * - tracker set, way and way flag
     - 64 x 16 = 1,024
     - compared with the lookup set every cycle for the held ways
   * - other tracker fields (state, allocation flag, count, partition, entry awaited, error)
     - 64 x 18 = 1,152
     - read by every tracker every cycle
   * - write-back entry lines (``awl_mshr_wb``)
     - 16 x 42 = 672
     - compared with the lookup line every cycle
   * - tag row write buffer, per tag bank (``awl_tagpipe_wbuf``)
     - 1 x (672 + 9 + 1) = 682, one row with its address and valid bit
     - searched by row address on every lookup
   * - tag pipeline P4 row
     - 672
     - written to its bank at commit
   * - tag pipeline window, P4 to P6
     - 907: the state bits of every way in P5 and P6 (2 x 16 x 11, P4 takes them from its row),
       and in each of the three entries the changed tag and its way, the tier and parity flags of
       every way, the ways whose tag it changed, the allocation, the tracker and write-back entry
       taken, and the line of that entry
     - merged into every decision
   * - ingress header entries
     - 40 x 90 = 3,600, one entry per module
     - every entry is compared and picked every cycle
   * - ingress age and match matrices
     - 1,600 and 992
     - read in parallel by the pick
   * - stash hint queue
     - 32 x 48 = 1,536
     - compared with every new hint for merging
   * - fill buffer readers
     - 16 x 4 x 14 = 896
     - small
   * - W skid buffer (``awl_axi``)
     - 2 x 289 = 578
     - small

At 256 sets the tag rows are 720 bits wide and the row address 6 bits, so a tag write buffer is
727 bits, the P4 row 720 and the window 916. The tracker set field shrinks by three bits per
tracker.

Assertions and tests
--------------------

The present assertions stay. These are built: no read of a row written in the same cycle in the
fill copies (``p_reader_copy_not_written``, ``p_bank_copy_not_written``) and in the write-data
buffers (``p_read_not_written``), a load after every grant and a grant before every load
(``p_load_follows_grant``, ``p_load_has_grant``), and one line store write per cycle counting
copies in their write cycle (``p_one_store_write``). ``p_sram_spacing`` already keeps bank accesses
two cycles apart. In ``awl_data_store``, ``p_read_not_written`` checks that no entry is read in the
cycle it is written, and ``p_one_reader_per_array`` that forwards and W never read one array in
one cycle.

The data unit testbench models the slot port with data one cycle after the request. The rate
test and the top-level performance tests measure whether the rates hold. The tests "fill hold"
and "fill beat 1" of the unit testbench cover fill picks held by the response port and a fill
command accepted in the cycle of its own beat 1, and the ``wdata`` configurations of two and eight
slots cover slot reads while beats land in other slots. The test "line store meetings" covers W reads with a forward
fetch and a landing in one cycle, and a copy waiting in the cycle before a landing. These directed
cases are still to be written:

- a partial write and a full write to one bank granted back to back from the gap cycles, under
  fills to the same bank;
- reset in the cycle of a buffer read grant, with a read of the same port in the first cycle
  after reset.
