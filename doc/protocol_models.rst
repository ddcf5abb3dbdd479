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
reports its counterexample. It also runs ``cex_single_reservation``, which switches the message
model back to one reservation per pool and reports finding P3 of the design review (see "Finding
P3"). A counterexample target also fails when its verifier reports an error other than the
assertion or deadlock that the target expects, so that a range error cannot stand in for the
finding. Neither target is part of CI.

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
  took what it waited for. A younger request that takes a member of a pool counts against every
  older request waiting for that pool, including one that holds its own reservation.

The pipeline model also checks that the row each decision is made from is the row after every
earlier commit, and that an operation that changes tag state finds its tracker and write-back
entry in P4.

Message model
=============

Each ingress entry accepts a request of its class, issues it, and sleeps with a reason when the
commit cannot complete. A commit decides from the current tag state, trackers and write-back
entries and does everything at once: hit, merge, forward, tracker and way allocation, victim
eviction, write-through, write-around and clean. The victim and the allocate policy of a miss are
free choices, so every replacement and partition policy is covered. Return reasons are taken in
the order of the tag pipeline: line busy, set full, tracker pool full, write-back pool full.

Trackers issue AR at allocation, or once the write-back entry of their line is freed. R returns
in any order across trackers. In ``awl_msgs_errors`` it may carry an RRESP error, which answers
every reader with ERR and keeps the way held until an internal operation invalidates it and the
tracker frees. A write-back entry is issued (AW and W), the memory takes the data then, and B
comes later. A full-line entry answers forwards until its B has arrived. A read that finds it after
its B is returned with line busy and replays once the entry is freed. Only a read that finds a
partial write-around allocates a tracker that waits, and its AR is sent once the entry is freed.

The ingress side follows the interface specification (sections "Reservation and return" and
"Issue rules"):

- A sleeper wakes on its event. A tracker close wakes every sleeper for a full set, a full tracker
  pool or a busy line, and a freed write-back entry wakes every sleeper for a full write-back pool
  or a busy line, whatever the line.
- Every request returned for want of a pool holds a reservation of that pool from that return
  until it commits, whatever its later returns. A holder takes a member only when more are free
  than there are older holders of the pool, and a request without a reservation only when more
  are free than there are holders. The model counts the holders in the step of the commit, without
  the registered counts of ``awl_ingress`` and ``awl_tagpipe``, which can only delay a take.
- The return that first gives a request a reservation leaves it woken, so it replays without an
  event. A holder that commits without taking a member of its pool wakes the sleepers of that pool
  as a tracker close or a freed write-back entry would.
- A request is not issued while an older request of its class to its line is uncommitted, or
  while an older request of any class that was returned for its line still waits, asleep or woken
  and not yet replayed.
- A request that misses is not issued while an older request returned for a full set still waits.
  The model has one set, and a request misses when its line has no valid way without an open
  tracker. Hits go past such a sleeper. With ``HOLD_MAY_ALLOC`` the rule holds instead every read
  and full-line write, hit or miss, and no partial write, which is how ``awl_ingress`` builds it.
- Among the requests of a class that these rules allow, woken ones go oldest first and ahead of
  requests that have never issued. Arbitration across classes is free, so the weighted round robin
  and the urgent pick are not relied on.

Data is tracked as an age per copy (newest, older, or corrupt) rather than as values. A write
makes every other copy of its line older, a partial write merges correctly only into the newest
copy, and a write-around merges into memory only when memory holds the version it was made
against. A read checks the age of the copy it returns.

Ingress entries, lines, ways, trackers and write-back entries are scalarsets, so rumur explores
one state for each set of states that differ only by a renaming of them. An entry keeps its class
as a field for this reason. Idle records are undefined.

The model runs at four sizes, two of them also with the set rule as built. All have one set, two
trackers and two write-back entries.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Lines, ways
     - Read entries, write entries
     - Also covers
     - States
     - Rules fired
     - Run time
   * - ``awl_msgs``
     - 3, 2
     - 2, 1
     - merges, forwards after B
     - 168,868
     - 1,032,089
     - 28 s
   * - ``awl_msgs_writes``
     - 3, 2
     - 1, 2
     - same-class write order
     - 259,907
     - 1,487,470
     - 46 s
   * - ``awl_msgs_errors``
     - 2, 1
     - 2, 1
     - RRESP errors, cleans, more trackers than ways
     - 50,674
     - 212,992
     - 5 s
   * - ``awl_msgs_four``
     - 2, 1
     - 2, 2
     - two requests of each class together
     - 136,159
     - 578,665
     - 19 s
   * - ``awl_msgs_errors_hold``
     - 2, 1
     - 2, 1
     - as ``awl_msgs_errors``, set rule as built
     - 52,159
     - 220,256
     - 4 s
   * - ``awl_msgs_four_hold``
     - 2, 1
     - 2, 2
     - as ``awl_msgs_four``, set rule as built
     - 137,867
     - 583,760
     - 18 s

The figures are from ``make model``. Run times are for two verifier threads on a shared machine
with a load average between 13 and 23 on eight cores, including the liveness pass. Only the two
configurations on three lines ever return a request for want of a pool. On two lines both members of a pool can be in use only on both lines,
and every further request then finds its line busy, so the four configurations on two lines have
the same states as with one reservation per pool. The reservations add about 15% to
``awl_msgs`` and 10% to ``awl_msgs_writes``.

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
- two read and two write entries on three lines, which does not finish within five minutes (see
  "Finding P3"). At the sizes that run in full, one of the two classes has a single entry.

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
decides from must equal it. Entries and lines are scalarsets, and ways, trackers and write-back
entries are not, because the victim pick and the allocation take the lowest free one.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Entries
     - Also covers
     - Depth
     - States
     - Rules fired
     - Run time
   * - ``awl_pipe``
     - 2
     - hits that change the replacement bit only
     - full
     - 327,824
     - 2,050,105
     - 42 s
   * - ``awl_pipe_noalloc``
     - 2
     - no-allocate reads, so trackers can run out while ways are free
     - full
     - 734,428
     - 4,862,832
     - 108 s
   * - ``awl_pipe_three``
     - 3
     - three operations in flight
     - 21 rules
     - 1,937,948
     - 14,183,759
     - 156 s

All have three lines, two ways, two trackers and two write-back entries, and the figures are from
``make model``. ``awl_pipe_three`` is a bounded run without the liveness check, because the full run did not finish in five minutes (it
had reached 2.4 million states with 214,000 still queued). Its depth of 21 rules (accepts and
cycles) holds the pipeline counterexamples found, the longest of which has 17.

The bounded count of ``awl_pipe_three`` changes from run to run of the same model (1,767,621,
1,775,842 and 1,937,948 states with two threads). We take the difference to come from the
threads, since one of them can reach a state first on a longer path, which the bound then cuts.
The same bounded run with one thread explored 1,937,953 states in 688 s without an error. Two
threads took 156 s in the last run, under a load average near 14, and 266 s in an earlier one
under a heavier load, close to the limit.

It leaves out:

- more than one set or bank, the XOR bank fold and the bank preference of the arbiter;
- the internal invalidate of a failed fill, parity repair, maintenance, partitions and bank queue
  slots;
- data values. The ghost row check stands for them, since the message model covers the data
  movement of each decision;
- RRPV beyond one bit. A hit sets the bit and a victim pick clears the others;
- the reservations of the pools and every issue rule except the same-line interlock. P3
  counts the free trackers and write-back entries only, and the issue choice is free. This covers
  every arbitration order, but not the blocking that the reservation and the issue rules add,
  which the message model checks.

Decisions made for the models
=============================

- Slice order is commit order. A read must see every write that committed before it, and a write
  never commits to a line while a read of that line waits for data from a tracker or a write-back
  entry. The message model checks the second rule as an assertion.
- New entries of a class issue in acceptance order, and woken entries go first, oldest first.
  Arbitration across classes is free, so the weighted round robin is not relied on.
- Every request returned for want of a pool holds its own reservation, as in ``awl_ingress``.
  The single reservation per pool that the model had before is kept behind the switch
  ``SINGLE_RESERVATION``, which only ``cex_single_reservation`` sets.
- A holder that waits for a pool is not exempt from the starvation check. With one reservation
  per pool the holder was exempt, because the one member kept for it could not be taken. Under the
  rule as built every waiter for a pool is a holder, so the exemption would have left no pool
  waiter checked.
- "Misses" in the set rule is read as the lookup outcome: no valid way of the line without an open
  tracker. Merges, forwards, write-arounds and writes to a busy line count as misses. Ingress
  cannot know this outcome at issue and holds every request that may allocate (a read or a
  full-line write). That form holds hits that the wording lets pass and lets partial writes pass,
  which never take a way. Both forms are run.
- A set-full sleeper wakes on every tracker close, and a line sleeper on every tracker close and
  every freed write-back entry.
- A read that finds a full-line write-back entry after its B is returned with ``RET_LINE_BUSY``
  and replays once the entry is freed, as the interface specification and the tag pipeline do.
  The previous version of the message model let such a read allocate a tracker whose AR waited for
  the entry to be freed. That form also passed every configuration, and it is no longer in the
  model.
- The memory performs a write when AW and W are sent and a read when R returns. No AR for a line
  may be outstanding while a write to it is, which the message model asserts.
- A newer row write replaces a buffered write of the same row. The buffer thus holds at most one
  row per set.
- The window counts cycles, not commits. With the read merging the buffer, it must hold every
  cycle from the read up to P4.

Counterexamples and the rules that fixed them
=============================================

Each rule is a constant ``FIX_...`` in its model, except the window depth of
``cex_window_depth``, which is the constant ``WINDOW``. Clearing the rule, or cutting the window
from 3 to 2, reproduces the counterexample, which ``make -C model counterexamples`` runs as the
named target.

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
     - Once its B has arrived, an entry takes no new forward. A later read is returned with line
       busy and replays once the entry is freed.
   * - ``cex_reserve``
     - A read miss with a dirty victim sleeps for a write-back entry. Each freed entry is taken
       by a younger write-around of the write class before the read replays.
     - Every request returned for want of a pool holds a reservation of it until it commits, and
       free members are kept for the holders in age order.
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

Finding P3: one reservation per pool
====================================

``cex_single_reservation`` sets ``SINGLE_RESERVATION``, which gives each pool one reservation for
the oldest request returned for want of it, kept until that request commits. While it is held, any
other request needs two free members. At two read and two write entries on three lines and one way
the model then finds a request that loses its replay without bound. With the rule as built, the
same trace cannot occur, because the read in step 4 below holds its own reservation and the
younger partial writes need more free entries than there are holders.

The full search at that size does not reach the error within five minutes, so the target is cut
down in two ways, and it alone runs three verifier threads:

- Data ages are dropped (``TRACK_DATA``). Every copy then stays newest, and the data checks pass
  trivially. Alone this cut left the search as large as before. It found the error after
  3,345,656 states and 15,072,375 rules in 293 s under a load average between 20 and 28.
- The loss bound is one (``LOSS_MAX``), so the second lost replay fails. With both cuts the error
  is found after 2,638,039 states and 11,680,477 rules in 249 s under a load average between 27
  and 30. This is the target as it stands.

The margin is not enough on a shared machine. In the ``make -C model counterexamples`` run that
followed, under a load average between 19 and 24, the same verifier had explored 2.05 million
states when the five-minute limit stopped it, so the target failed on its time-out. Every other
counterexample target passed in that run.

The trace has 27 rules. As seen at the slice ports:

#. A partial write to line A misses and becomes a write-around, and a full-line write to line C
   in a no-allocate partition becomes a write-through, so both write-back entries are busy.
#. A full-line write W to line B, also no-allocate, is returned with ``RET_WB_FULL`` and takes
   the reservation.
#. A full-line write to C in an allocating partition takes the only way once the write-through
   has had its B, so C is dirty. One entry is then free.
#. A read R of line A misses, and its victim C is dirty, so it needs a write-back entry. The free
   one is reserved, so R is returned with ``RET_WB_FULL``. A no-allocate read of B opens a tracker,
   and its AXI R is held back.
#. The second entry frees. W replays, finds the tracker of B and sleeps with ``RET_LINE_BUSY``,
   keeping the reservation.
#. With both entries free, a younger partial write to A takes one as a write-around before R
   replays, and R is returned again. This repeats after every B.

R is returned for as long as the read of B waits for its data. The directed test of the same name
runs this case on the small build (four ways, four write-back entries). It passes when R is
answered before the fill of B returns.

With the rule as built, the same size without the cuts and without the liveness pass explored
more than 3.27 million states in 280 s with three threads and found no error before the five-minute
limit stopped it, with tens of thousands of states still queued. It is therefore not checked at
that size, and ``make model`` does not run it.
