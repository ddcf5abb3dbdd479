===============
Protocol models
===============

The ordering and replay rules of the trackers, the write-back buffer and the memory port are
checked in two Murphi models before the RTL of ``awl_mshr`` and ``awl_tagpipe`` is relied on. The
message model (``model/awl_msgs.m``) follows requests, trackers, write-back entries and AXI
transfers one message at a time, with the tag pipeline reduced to an atomic commit. The pipeline
model (``model/awl_pipe.m``) follows the tag pipeline cycle by cycle, with its tag row, row write
buffer, forwarding window, searches and reservations. Both run under rumur.

``make model`` installs rumur when it is missing, generates and compiles each verifier, runs every
configuration below and fails on an error, a crash or a run past five minutes.
``make -C model counterexamples`` clears one rule at a time and passes only if each verifier then
reports its counterexample. Neither target is part of CI.

What the models check
=====================

Both models check these properties in every state:

- Ownership: at most one open tracker per line, at most one write-back entry per line, no two open
  trackers holding one way, and one way per line.
- Write-backs: a dirty victim always gets a write-back entry, and a dirty line never has one at
  the same time, so a dirty copy is written to memory once per eviction or clean.
- Progress: from every reachable state the slice can drain to idle (a rumur liveness property),
  and no state is a deadlock.

The message model also checks:

- Data: every read returns the newest write to its line in commit order, and the newest data of
  every line is always in memory, in a dirty way or in an entry that has not reached memory.
- Memory order: no AR for a line is issued while a write-back entry holds it.
- Starvation: a request that waits for a resource or a line loses its replay to a younger request
  at most twice (``LOSS_MAX``). A lost replay is one that ends asleep again after a younger request
  took what it waited for.

The pipeline model also checks that the row each decision is made from is the row after every
earlier commit, and that an operation that changes tag state finds its tracker and write-back
entry in P4.

Message model
=============

Each ingress entry accepts a request of its class, issues it, and sleeps with a reason when the
commit cannot complete. A commit decides from the current tag state, trackers and write-back
entries and does everything at once: hit, merge, forward, tracker and way allocation, victim
eviction, write-through, write-around and clean. The victim and the allocate policy of a miss are
free choices, so every replacement and partition policy is covered. Trackers issue AR at
allocation, or at the B of the partial entry they wait for. R returns in any order across
trackers. In ``awl_msgs_errors`` it may carry an RRESP error, which answers every reader with ERR
and keeps the way held until an internal operation invalidates it and the tracker frees. A
write-back entry is issued (AW and W), the memory takes the data then, and B comes later. Forwards are answered from the entry's data at any time before it is
freed.

Data is tracked as an age per copy (newest, older, or corrupt) rather than as values. A write
makes every other copy of its line older, a partial write merges correctly only into the newest
copy, and a write-around merges into memory only when memory holds the version it was made
against. A read checks the age of the copy it returns.

The model runs at three sizes. All have one set, two trackers and two write-back entries.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Lines, ways
     - Read entries, write entries
     - Also covers
     - States
     - Run time
   * - ``awl_msgs``
     - 3, 2
     - 2, 1
     - merges, forwards after B
     - 237,752
     - 31 s
   * - ``awl_msgs_writes``
     - 3, 2
     - 1, 2
     - same-class write order
     - 364,847
     - 52 s
   * - ``awl_msgs_errors``
     - 2, 1
     - 2, 1
     - RRESP errors, cleans, more trackers than ways
     - 90,903
     - 7 s

Run times are for two verifier threads on the development machine, including the liveness pass.

It leaves out:

- the tag pipeline, its forwarding and its replays, which the pipeline model covers;
- the stash class and maintenance as separate classes. A stash behaves as a full-line write, and
  the over-quota write-through is the free choice of the allocate policy. Cleans are issued by the
  write class in ``awl_msgs_errors`` only. Invalidate by range is not modeled;
- BRESP errors, the per-ID read FIFO of ``awl_axi`` (each tracker has its own ID at this size),
  bank queues, credits and the hint queue;
- the merge limit of four, which is two here. With two read entries no tracker fills up, so a read
  that sleeps on a full tracker is covered only through the path it shares with a write that
  sleeps on the line;
- more than three ingress entries. Two read and two write entries together did not finish within
  five minutes.

Pipeline model
==============

One set lives in one tag bank, so every operation meets every other one in the forwarding window.
Each cycle the model runs P2 search, P4 commit, P3 decision, the bank port, the window shift and
P0 issue, in that order, and a tracker may close and a write-back entry may free at the end of the
cycle. The issue choice, including a bubble, is free among the entries that the same-line
interlock allows.

- P1 reads the row from the bank and, with the rule below, from the row write buffer as it stands
  in that cycle.
- P2 searches the trackers and write-back entries for the line and notes the held ways, all as
  they stand at the start of the cycle.
- P3 forwards the newest row of the operation in P4, of the window and of the buffer, adds the
  trackers and write-back entries allocated since the search, decides, and reserves a tracker and
  a write-back entry counting the one that P4 takes this cycle.
- P4 commits. A merge or forward whose tracker or entry went away since P2 is returned and replays
  at once. Every other change of tag state must find its resources, or the model stops.
- A row write goes to the bank when P1 does not read it, and otherwise to the buffer, where a newer
  write of the same row replaces the older one. The buffer drains in a cycle without a read or a
  row write.
- A returned operation sleeps with its reason, and wakes at once when a matching event came after
  its issue.

The check of the forwarding is direct. A ghost row follows every commit, and the row that P3
decides from must equal it.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Entries
     - Also covers
     - Depth
     - States
     - Run time
   * - ``awl_pipe``
     - 2
     - hits that change the replacement bit only
     - full
     - 507,031
     - 37 s
   * - ``awl_pipe_noalloc``
     - 2
     - no-allocate reads, so trackers can run out while ways are free
     - full
     - 1,100,513
     - 80 s
   * - ``awl_pipe_three``
     - 3
     - three operations in flight
     - 18 rules
     - 2,437,467
     - 60 s

All have three lines, two ways, two trackers and two write-back entries. ``awl_pipe_three`` is a
bounded run without the liveness check, because the full run did not finish in five minutes. Its
depth of 18 rules (accepts and cycles) holds the pipeline counterexamples found, the longest of
which has 17.

It leaves out:

- more than one set or bank, the XOR bank fold and the bank preference of the arbiter;
- the internal invalidate of a failed fill, parity repair, maintenance, partitions and bank queue
  slots;
- data values. The ghost row check stands for them, since the message model covers the data
  movement of each decision;
- RRPV beyond one bit. A hit sets the bit and a victim pick clears the others.

Decisions made for the models
=============================

- Slice order is commit order. A read must see every write that committed before it, and a write
  never commits to a line while a read of that line waits for data from a tracker or a write-back
  entry. The message model checks the second rule as an assertion.
- New entries of a class issue in acceptance order, and woken entries go first, oldest first.
  Arbitration across classes is free, so the weighted round robin is not relied on.
- A freed tracker or write-back entry is reserved for the oldest waiting request that holds no
  reservation of that kind, so several reservations can be held at once. The ingress unit keeps a
  single reservation per pool, for the oldest waiter. Only the first form was run.
- A set-full sleeper wakes on every tracker close of its set.
- The memory performs a write when AW and W are sent and a read when R returns. No AR for a line
  may be outstanding while a write to it is, which the message model asserts.
- A newer row write replaces a buffered write of the same row. The buffer thus holds at most one
  row per set.
- The window counts cycles, not commits. With the read merging the buffer, it must hold every
  cycle from the read up to P4.

Counterexamples and the rules that fixed them
=============================================

Each rule is a constant ``FIX_...`` in its model. Clearing it reproduces the counterexample, which
``make -C model counterexamples`` runs as the named target.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Target
     - Counterexample
     - Rule
   * - ``cex_class_order``
     - Write A misses with no-allocate while both write-back entries are busy and sleeps. Write
       B of the same class to the same line then allocates the line and commits ahead of A. A
       later writes over B.
     - A request is not issued while an older request of its class to the same line is
       uncommitted.
   * - ``cex_late_forward``
     - Two reads take turns forwarding from a full-line write-back entry after its B. The forward
       count never returns to zero, so the entry is never freed and a write to the line sleeps
       forever.
     - Once its B has arrived, an entry takes no new forward. A later read sleeps until the entry
       is freed and then misses.
   * - ``cex_reserve``
     - A read miss with a dirty victim sleeps for a write-back entry. Each freed entry is taken
       by a younger write-around of the write class before the read replays.
     - A freed tracker or write-back entry is reserved for the oldest request waiting for one.
   * - ``cex_line_order``
     - A write sleeps on the tracker of a no-allocate read miss. When it closes, a younger
       no-allocate read of the line opens a new tracker before the write replays, again and
       again.
     - A request is not issued while an older request of any class waits for its line, asleep or
       woken and not yet replayed.
   * - ``cex_set_order``
     - A full-line write sleeps because every way of its set is held. Each time a tracker closes, a
       younger read miss of the set takes the freed way first. This needs more trackers than ways
       in the set, which holds at full size.
     - A request is not issued while an older request waits for a way of its set.
   * - ``cex_wake_from_issue``
     - A read miss and a write are in the pipeline when both trackers close. They return with
       set full and line busy after the events and sleep with nothing left to wake them.
     - Wake events are recorded from the cycle of issue.
   * - ``cex_reserve_counts_p4``
     - One tracker is free. Two no-allocate read misses issue back to back. P3 of the second
       counts the tracker that the first takes in P4 as free, and the second reaches P4 with no
       tracker for a committed change.
     - Reservation in P3 counts the resources of the operation in P4.
   * - ``cex_window``
     - Miss A commits while operation C reads the bank, so A's row waits in the buffer. B reads
       the bank in the next cycle, the buffer drains in the cycle after, and when B reaches P3, C
       is in P4 and writes no row. B decides from a row without A's allocation.
     - The row read merges the bank's row write buffer as it stands in the read cycle.
   * - ``cex_window_depth``
     - With the read merging the buffer, a window of P4 and one earlier cycle misses the row
       written in the cycle of the read, once the buffer has drained.
     - The window holds the operation in P4 and the row writes of the two cycles before it.

Before the read merged the buffer, we tried counting a buffer drain as a window row write instead.
With a window of P4 and one earlier cycle it passed the two-entry model (402,870 states) and a
bounded run of three entries to 20 rules (3,729,115 states). We kept the read merge, which is the
rule of the tag pipeline notes (section "Tag banks").
