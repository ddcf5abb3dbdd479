=====================
Top-level test plan
=====================

The top-level testbench drives every port of the slice with bus-functional models and leaves the
checking of data, ordering, write-backs, way masks and occupancy to the checker, which runs the
reference model throughout every test. The tests add the checks that need a directed stimulus:
timing around reset, register values, error reporting, the outcome of one corner case, and the
performance targets. Everything here is written from the interface specification and the
register map, and no expected value is taken from the design.

Testbench
=========

``dv/tb/tb_top.sv`` holds the clock, reset, the slice ``u_dut``, the models and the checker
``u_chk``. A test is a task in ``dv/tests/<name>.svh``, selected with ``+TEST=<name>`` and run in a
process of its own. Every test ends in exactly one line, ``TEST <name> PASSED`` or
``TEST <name> FAILED (<reason>)``.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Role
   * - ``u_core``
     - ``awl_core_bfm``
     - core requester: RD and WB credit counters, one queue per class, tags per source, write
       data in request order and never ahead of its request, random ready on responses and
       completions, results kept per request
   * - ``u_stash``
     - ``awl_stash_bfm``
     - stash requester with ST credits, hint bit and target core, and a hint receiver with its own
       backpressure that records every hint
   * - ``u_mem``
     - ``awl_axi_mem``
     - AXI4 memory: sparse line image, latency, ID reordering, beat interleaving, stalls on every
       channel, RRESP and BRESP errors on chosen lines, protocol checks
   * - ``u_apb``
     - ``awl_apb_bfm``
     - APB4 master, back-to-back transfers, PSLVERR compared with the expected value
   * - ``u_chk``
     - ``awl_checker``
     - reference model and the invariants, fed from every port and the commit record

The memory image starts as a pattern derived from each line address (``init_pattern``). A write is
applied to the image when its AW and both W beats have arrived. A write answered with an injected
BRESP error leaves the image unchanged, because the specification says its data is lost. The memory
checks that every burst is two beats of 32 bytes, INCR, aligned, with the fixed cache and
protection values, WLAST on the second beat only, no second write to a line whose first has no B
yet, and no AR to a line whose write has no B yet. Reset of the slice also resets the memory's
channels, as the specification requires of the AXI interface, and keeps the image.

The testbench itself checks, in every test:

- no ready, valid or credit output, and no ``PREADY``, in any cycle with ``i_rst_n`` low, the first
  one included;
- ``o_axi_bready`` and ``o_axi_rready`` low in the first cycle after reset, and no valid from then
  until the first credit is returned;
- credit counters never above ``RD_CREDITS``, ``WB_CREDITS`` or ``ST_CREDITS``;
- response beats contiguous, beat 0 first, one status per response, and every response or
  completion matching an outstanding request;
- payloads held while a valid is stalled, and no APB wait state;
- a watchdog that fails a test after 5,000 cycles without any handshake or credit.

Configurations
==============

.. list-table::
   :header-rows: 1

   * - Name
     - ``SETS``
     - ``WAYS``
     - ``TRACKERS``
     - ``WB_ENTRIES``
   * - ``full``
     - 2048
     - 16
     - 64
     - 16
   * - ``small``
     - 16
     - 4
     - 8
     - 4
   * - ``one_credit``
     - 16
     - 4
     - 8
     - 4

The sizes come from the defines ``AWL_SETS``, ``AWL_WAYS``, ``AWL_TRACKERS`` and
``AWL_WB_ENTRIES``. Credits keep their defaults, except in ``one_credit``, which has the small
sizes with ``WB_CREDITS`` and ``ST_CREDITS`` of 1 (defines ``AWL_WB_CREDITS`` and
``AWL_ST_CREDITS``, and ``AWL_RD_CREDITS`` for reads). The small configuration fills sets, trackers and
write-back entries within a few requests, so most directed tests run there. Tests that need 16 ways,
16 read IDs in flight or the full array run at full size.

Running
=======

``make test`` runs ``dv/run_tests.sh``. It builds each configuration once in ``build/tb/<config>``
(Verilator with ``--timing --assert``, ``--x-initial unique --x-assign unique``), runs every line of
``dv/tests/list.txt`` (test, seed, configuration) with ``+verilator+rand+reset+2`` and the seed,
and runs every configuration of every ``dv/unit/*/run.sh``. Each build and run is a target of a
makefile that the script writes in ``build/tb/jobs.mk``, so one make jobserver shares the cores
among the simulations and the C++ compiles. The top-level builds start first, and the runs of
the full configuration come first in the goal list, although with two jobs make was seen to take
them last. It prints one line per
test and ends with
``N passed, N failed``. A run without its PASSED line, a crash, a time-out or a failed build counts
as a failure. A top-level run is stopped after 3,600 s (``RUN_LIMIT``), a backstop behind the
cycle watchdog of the testbench.

A known failure is listed in ``dv/tests/known_issues.txt`` with its reason. A line names one run
by the test, seed and configuration of its line in the test list (``victim_tiers_traffic 1
small``), or one unit testbench configuration (``unit/tagpipe/small``), so that it never hides
another seed or configuration of the same test. A listed run is still run. When it fails it is
reported as ``KNOWN`` and counted on a line of its own before the summary, and when it passes it
counts as passed, with a ``NOTE`` that its line can go. A line in neither form stops the script
with a failure.

Run time
========

The aims are 10 minutes for lint, elaboration and ``make test``, and 30 minutes for the whole CI
run with coverage, formal proofs and mutants. CI fails after 120 minutes, and the whole run must
end well inside that on a machine with 2 cores. A top-level run line reports its run time in
seconds. ``make test`` writes the wall and CPU seconds of every build and run to
``build/tb/times.txt`` and prints their CPU total, ``make mutants`` prints the CPU seconds of
each row, and ``.ci/run`` prints the number of cores and the elapsed time, CPU time and load
average of each of its steps. CPU time is the figure to compare, because the machines are
shared.

Every C++ compile goes through ccache, with the cache in ``build/ccache``. The unit testbench
builds then compile the Verilator runtime once per set of flags, which took a build of a
``rtl/prim`` testbench from 36 to 6 CPU seconds. A top-level mutant row waits for the top-level
builds of ``make test`` and copies from them the objects of every generated file that its fault
leaves unchanged, with the precompiled headers and the Verilator runtime, so it compiles only the
files that its fault changes, at ``-O0``, whatever the compiler cache holds. It compiles through
the cache instead when a model header differs, when the build of ``make test`` did not finish, or
when that build used another compiler or ``TB_CXX_OPT`` (``build/tb/<config>/compiler``).

- Before the shared jobserver, ``make test`` with coverage took 24 minutes and ``.ci/run`` 42
  minutes (181 CPU minutes) on a shared 8-core machine.
- A later run of ``.ci/run`` with ``JOBS=8``, on a machine at a load average of 24 to 41 from
  other work, was stopped after 60 minutes with the two coverage builds still compiling.
- With the scripts of this note, ``.ci/run`` with ``JOBS=8`` ran on a clean clone for 94
  minutes on the shared 8-core machine, at a load average of 20 to 43 (30 to 39 for most of the
  run) from other work, and was stopped unfinished. Lint and elaboration passed. The coverage
  builds took 715 CPU seconds (full size, 76 minutes of wall time) and 420 CPU seconds (small,
  57 minutes). The 51 unit testbench verdicts that had come in all passed. No top-level run had
  finished, because the unit runs were queued ahead of them (the full-size runs now come first).
  Of the 30 live mutant rows, 29 finished with the status recorded in the table in 148 CPU
  minutes, of which 107 went to five top-level rows that compiled in full while the small build
  of ``make test`` was compiling (a row now waits for that build).
- ``make formal`` with ``FORMAL_JOBS=3`` passed in 38 minutes of wall time and 12.4 CPU minutes
  at the same load. sby reports a process time that sums all tasks so far, so the CPU time of
  each task is not known. The tasks ended after 12 minutes (``wb``), 18 (``wb_cover``), 21
  (``evict``, ``evict_reach``), 31 (``trk_cover``), 37 (``trk``) and 38 (``progress``,
  ``progress_reach``).
- An earlier ``.ci/run``, with ``JOBS=8`` on a clean clone with an empty HOME,
  passed in 55.9 minutes and 207.6 CPU minutes (user and system time) on the shared 8-core
  machine. Its load average was 21 at the start, from a synthesis, three layouts and a netlist
  build beside it, and fell to about 5 by the end, after two of the layouts were stopped. The
  first step (lint, elaboration, ``make test`` and ``make mutants`` on one jobserver) took 52.5
  minutes and 187.2 CPU minutes. Within it ``make test`` took 49.8 minutes and 73.7 CPU minutes
  for 103 jobs: the full-size coverage build 37.8 minutes of wall time (1,458 CPU seconds), the
  small one 34.4 minutes (1,380), ``maint_bound`` 397 CPU seconds, ``random_traffic_full`` 107
  for seed 6, and the other top-level runs under 30 seconds each. ``make mutants`` took 111.3 CPU
  minutes, of which 71.6 went to three top-level rows (``M21``, ``M27``, ``M32``, about 1,430
  CPU seconds each) that compiled in full, and 14.6 to ``M05``. ``make formal`` with 8 jobs took
  192 seconds and 20.2 CPU minutes, and ``make coverage`` 8 seconds.
- The three rows that compiled in full were taken to have started before ``make test`` had
  created the lock file that a row waits on, so ``.ci/run`` now runs ``make mutants`` after
  ``make test``. The next run showed that this was not the cause.
- That run, of the same RTL with ``make mutants`` after ``make test``, on a clean clone with an
  empty HOME and ``JOBS=8``, on the 8-core machine with no other work, passed in 37.1 minutes
  and 228.7 CPU minutes. Lint, elaboration and ``make test`` took 16.3 minutes and 88.2 CPU
  minutes, ``make test`` alone 16.3 minutes and 86.5 CPU minutes for 103 jobs. ``make mutants``
  took 16.5 minutes and 117.6 CPU minutes, ``make formal`` 4.1 minutes and 22.7 CPU minutes,
  ``make coverage`` 6 seconds. ``M21``, ``M27`` and ``M32`` again compiled in full (1,496, 1,476
  and 1,493 CPU seconds) with the builds of ``make test`` already in the cache, so the cache does
  not serve these three faults, for a reason not yet examined. ``M05`` took 926 CPU seconds and
  every other row 243 or less.
- No run with ``JOBS=2`` was made of that version. At 228.7 CPU minutes a 2-core run would need at
  least 115 minutes, past the 90-minute aim and close to the 120 minutes after which CI fails, and
  the two aims on 8 cores are missed too (37.1 and 16.3 minutes against 30 and 10).
- ``M21`` and ``M32`` compiled in full because Verilator's DFG pass numbers its temporaries
  across the whole model, so that their faults renumbered them and changed the model header, and
  ``M27`` because its read past the end of a vector adds a variable to the header. The mutation
  note gives the details. The top-level builds now run with DFG off, which leaves two changed C++
  files for each of ``M21`` and ``M32`` in the small configuration, and a mutant row compiles the
  files that differ from the build of ``make test`` at ``-O0``.
- The top-level builds are now compiled at ``-O1`` instead of Verilator's ``-Os``. The largest
  file of the full-size coverage build (``Vtb_top___024root__29.cpp``, 3.2 MB) had compiled in 15
  CPU seconds at ``-O0``, 51 at ``-O1`` and 68 at ``-Os``.
- With both changes, ``make test`` with ``JOBS=2`` on the shared 8-core machine, at a load average
  of 14 to 24 from other work, passed (199 passed, 0 failed) in 89.2 minutes and 69.2 CPU minutes
  for 103 jobs, against 86.5 CPU minutes in the earlier run. The full-size testbench was built in
  936 CPU seconds and the small one in 909, against 1,458 and 1,380. The unit testbenches took
  25.3 CPU minutes, the largest being ``awl_data`` full (167 CPU seconds), the tag pipeline
  ``wide``, ``full`` and ``small`` configurations (162, 147 and 144) and ``awl_data`` small
  (112). The top-level runs took 13.2 CPU minutes, of which ``maint_bound`` took 328 CPU seconds
  (397 at ``-Os`` in the earlier run) and ``random_traffic_full`` 102 for seed 5. The throughput
  and isolation results of the ``perf_`` tests were the same as at ``-Os`` with DFG on.
- ``make mutants`` was not run after the change. Run alone with ``--jobs 1`` after that
  ``make test``, ``M21`` was killed by ``stash_modes`` in 64 CPU seconds (1,496 before), and
  ``M27``, which compiled all 71 C++ files at ``-O0``, by ``credits_classes`` in 589 CPU seconds
  (1,476 before), and ``M32`` by ``p1_line_sleeper`` in 60 CPU seconds (1,493 before). The
  three rows took 11.9 CPU minutes against 74 before.
- A later ``.ci/run`` ran on a clean clone with an empty HOME and ``JOBS=4``,
  on the 8-core machine shared with two to four layouts and a full-size synthesis (load average
  12 to 20). Lint, elaboration and ``make test`` took 58.6 minutes and 73.1 CPU minutes, with
  204 passed and 1 failed, and the run stopped there. The failure was ``victim_tiers_traffic``
  seed 1 small, which was then listed as a known issue. It has left the known issues since. With
  the fifth phase both seeds passed (see Victim tiers under traffic), and
  ``dv/tests/known_issues.txt`` now lists no run. The later steps were then run by hand in the
  same clone. ``make mutants`` with ``JOBS=4`` took 30.5 minutes and 98.9 CPU minutes, and
  failed only on ``M27``, which survived after its loop moved into ``awl_ingress_pkg`` and is now
  waived. Its largest rows were ``M23`` (1,239 CPU seconds),
  ``M33`` (1,128), ``M21`` (830) and ``M22`` (790), so ``M21`` did not repeat its 64 seconds of
  the run alone, for a reason not examined. ``M05`` reused its proof and took 308 CPU seconds.
  ``make formal`` with ``FORMAL_JOBS=2`` passed in 18.5 minutes and 20.8 CPU minutes, and
  ``make coverage`` passed. Together that is about 193 CPU minutes, or at least 97 minutes on 2
  cores.
- ``make mutants`` now reuses the recorded results of the equivalent and waived rows while their
  sources are unchanged (see the mutation note, Reused results). In that run those rows had
  taken at least 44.6 of the 98.9 CPU minutes (``M23`` 1,239 CPU seconds, ``M33`` 1,128 and
  ``M05`` 308). Measured afterwards on the shared machine (load average 13 to 24) with
  ``COVERAGE=0 python3 scripts/mutants.py run --skip-baseline --reuse-proofs --reuse-waivers
  --jobs 2``, after a build of both top-level configurations without coverage in the same tree,
  the step reused 5 rows, ran 25 with the statuses of the table, and took 16.8 CPU minutes and
  9.0 minutes. The same five rows, run without reuse by ``--rows``, took 58.3 CPU minutes. The
  mutation note (Run cost) gives the rows.
- The two top-level builds without coverage took 924 CPU seconds (full) and 683 (small), in
  ``COVERAGE=0 JOBS=2 bash dv/run_tests.sh victim_tiers_traffic trk_commit_load``.
- No whole ``.ci/run`` and no whole ``make test`` was run after these changes. From the figures
  above (lint, elaboration and ``make test`` 73.1 CPU minutes in the last CI run, mutants 16.8,
  formal 20.8), the CI run needs about 111 CPU minutes, so about 56 minutes on 2 cores with both
  busy. The formal step alone took 18.5 minutes of wall time with 2 jobs, which puts a
  2-core run near 70 minutes. The mutant figure is from builds without coverage and a compiler
  cache that already held some rows' ``-O0`` files, so CI will take somewhat more.
- The next ``.ci/run`` (clean clone, empty HOME, ``JOBS=8``, with two layouts, a netlist build
  and other tests on the machine, load average 6 to 16) passed in 48 minutes and 227 CPU
  minutes, which disproves that estimate. Lint, elaboration and ``make test`` took 24.1 minutes
  and 75.8 CPU minutes for 118 jobs (214 passed), ``make mutants`` 19.6 minutes and 131.9 CPU
  minutes, ``make formal`` 5.0 minutes and 19.2 CPU minutes, and ``make coverage`` 7 s. The
  mutant step reused 4 rows, and its eight top-level rows started together and took 760 to 800
  CPU seconds each, with 56 to 84 of their 95 compiles missing the cache. At 227 CPU minutes a
  2-core run needs at least 114 minutes.
- By hand, a tree built with ``bash dv/run_tests.sh smoke_paths`` into an empty cache, and then a
  copy with the fault of ``M24`` built with ``TB_REFERENCE`` pointing at it, missed 1 of 95
  compiles. Why the rows of the CI run missed the entries of ``make test`` was not found. In
  the CI clone afterwards, ``M21``, ``M22`` and ``M24`` took 49 to 58 CPU seconds each.
- We then looked for the cause on a tree of the same RTL and scripts, with ccache 4.11.2 and its
  debug log, after ``make test`` with ``JOBS=2`` had built both top-level configurations. The
  mutant script of that CI run, which starts the top-level rows together, ran ``M21`` and
  ``M22`` with ``--jobs 2``, and then the seven top-level rows that CI runs with ``--jobs 8`` on
  two cores. Every row missed the cache on exactly its ``-O0`` files (0 to 4 of 95) and took 44
  to 93 CPU seconds. The cache held 0.1 of its 5 GiB and had recorded no cleanup, so neither
  eviction nor rows running together account for the misses of the CI run. The hashed inputs of
  a compile (a command line without paths of the tree, the source digest, ``LANG``, the size and
  time of the compiler and the bytes of the precompiled header) do not depend on the tree. What
  differed in CI was not found. Whether the unit rows that ran before the top-level rows, or the
  environment of ``.ci/run``, played a part was not examined.
- A top-level row therefore no longer depends on the cache for its unchanged files, as described
  above, and the top-level rows start together again. With an empty compiler cache, ``M24`` and
  ``M32`` compiled 1 and 4 files and took 39 and 54 CPU seconds. After the same builds of
  ``make test``, ``python3 scripts/mutants.py run --rows M21 M22 M24 M25 M28 M30 M32
  --skip-baseline --jobs 2`` compiled 1 to 4 files per row, every row was killed by the test of
  the table, and the seven rows took 4.8 CPU minutes (33 to 73 CPU seconds each), against 91.2
  CPU minutes (760 to 798 each) in the last CI run.
- ``make test`` with ``JOBS=2`` under ``nice -n 10``, from an empty ``build/`` folder and cache
  on the shared 8-core machine (load average about 20), with the scripts before the shared
  objects, passed (214 passed, 0 failed) in 62.2 CPU minutes for 118 jobs. It took 82 minutes,
  of which about 12 were pauses for the row measurements above. The two top-level builds took
  31.9 CPU minutes (full 1,207 CPU seconds, small 706), the 45 unit testbench configurations
  19.6 and the 71 top-level runs 10.8, the longest being ``maint_bound`` (230 CPU seconds) and
  ``random_traffic_full`` (81 and 76). The largest unit configurations were ``awl_data`` full
  (172), the tag pipeline ``wide``, ``small`` and ``full`` (125, 110 and 96) and ``awl_data``
  small (87). The cache ended at 0.5 GiB with no cleanup, and ccache itself took about 2% of
  the wall time of the first 215 compiles.
- Over a third of the full-size build is one file. ``Vtb_top_tb_top__37.cpp`` (17 MB) holds a
  single function of 188,167 lines, the clocked block of the testbench with the loops of the
  reference model unrolled, and its compile at ``-O1`` took more than 440 CPU seconds. Its
  counterpart in the small configuration (4.7 MB) compiled in 16 CPU seconds at ``-O0``, but
  ``random_traffic`` seed 1 small then ran in 28 CPU seconds instead of 11, so the file keeps
  ``-O1``. Fewer unrolled loops would shorten this compile, but they change the generated model,
  and that was not tried. No change to ``make test`` was made, and it was not run again.
- In the last CI run the other mutant rows took 40.4 CPU minutes, of which 17.7 went to
  ``M05``, whose recorded proof no longer matched its sources, so it was built, run and proved
  again. With the top-level rows at their new cost the mutant step comes to about 45 CPU
  minutes, or about 28 once the table records the proof of ``M05`` on the current sources.
  Neither figure has been measured in a whole run of ``make mutants``.
- A ``.ci/run`` before the R input stage (clean clone, empty HOME, ``JOBS=8``, beside one layout
  on the 8-core machine, load average 7 to 15) passed in 55 minutes and 217 CPU minutes. Lint, elaboration and
  ``make test`` took 32.4 minutes and 102.3 CPU minutes for 134 jobs (230 passed, 1 known
  failure). The three top-level builds took 1,463 (full), 1,185 (``one_credit``) and 1,095
  (small) CPU seconds, and the largest runs were ``maint_bound`` (281) and the ``awl_data`` full
  unit configuration (234). ``make mutants`` took 19.4 minutes and 96.0 CPU minutes. It reused 2
  rows, the seven top-level rows took 55 to 172 CPU seconds each, and the proofs of ``M05``,
  ``M08`` and ``M23`` took 1,019, 674 and 2,001 CPU seconds, because assertions added to their
  files had changed the sources. The table now records those three proofs on the present
  sources. ``make formal`` took 197 seconds and 18.9 CPU minutes, ``make coverage`` 9 seconds.
  At 217 CPU minutes a 2-core run needs at least 109 minutes, and without the three proofs about
  155 CPU minutes, or 78 minutes.
- The last ``.ci/run`` (clean clone, empty HOME, ``JOBS=8``, on the 8-core machine with no other
  work) passed in 15 minutes and 69.8 CPU minutes. Lint, elaboration and ``make test`` took 12.3
  minutes and 49.7 CPU minutes for 140 jobs (237 passed). The three top-level builds took 725
  (full), 566 (``one_credit``) and 488 (small) CPU seconds, and the largest runs were
  ``maint_bound`` (158) and the ``awl_data`` full unit configuration (101). ``make mutants``
  took 1.6 minutes and 11.2 CPU minutes, with every proof and waiver reused, ``make formal``
  1.4 minutes and 8.8 CPU minutes, and ``make coverage`` 4 seconds. At 69.8 CPU minutes a 2-core
  run needs at least 35 minutes. The builds took about half the CPU time of the runs before on
  the same RTL size, which were made beside layouts, and that difference has not been examined.

Tests
=====

.. list-table::
   :header-rows: 1

   * - Test
     - Config
     - Stimulus and checks beyond the checker
   * - ``smoke_paths``
     - full, small
     - read miss (one AR, memory data), read hit (no AR), full-line write hit, full-line write
       misses filling a set with dirty lines (no AR), one more write whose dirty victim goes out
       through AW, W and B exactly once with the right data, then every line read back
   * - ``reset_first_cycle``
     - full, small
     - APB reads of ``ID`` and ``STATUS`` from the first cycle after reset, ``INIT_DONE`` clear
       before ``SETS/4`` cycles and set once credits return, first credit at most 4 cycles after
       the walk, exactly the configured credits, core and stash requests accepted in the first
       cycle their credit allows, a maintenance command written during the walk (at full size)
       held and run
   * - ``reset_mid_traffic``
     - small, 2 seeds, full
     - three resets under random traffic with backpressure, the last in a maintenance walk. After
       each, an APB read of ``ID`` in the first cycle, a read accepted in the cycle after the first
       RD credit and ``MAINT_STATUS`` clear. Then traffic resumes and the quiescent check passes.
       A fourth reset comes while the memory holds ARREADY and WREADY low, with the AR of a read
       miss and the W of a partial stash write-around waiting. ARVALID, AWVALID, WVALID, BREADY and
       RREADY must be low in the first cycle of that reset and the memory model must be idle after
       it. A miss and a hit of the read's line then complete with the memory's data and one AR, the
       write-around line keeps its old memory contents, and the memory check closes the test
   * - ``random_traffic``, ``random_traffic_full``
     - small, 4 seeds, and full, 2 seeds
     - one test under two names, so that the full-size seeds can carry a known issue of their
       own. Reads, full and partial writes and stashes over hot sets that hold twice as many lines as
       ways (4 sets small, 8 full) and lines spread over the array (16 small, 512 full), four
       partitions (way mask, quota, no-allocate), backpressure on every channel, AXI reordering,
       interleaving and jittered latency. Under traffic, way mask, quota, enforcement mode,
       allocation policy and stash mode are changed, and clean and invalidate by range and by
       partition run (all four at the small size, two per seed at full size) with ``ARB_WEIGHT``
       0x8224. RRESP and BRESP errors hit four lines. Then a phase with 300-cycle reads and 200-cycle
       writes over fresh lines, into which a burst of twice as many read misses as trackers, to
       lines outside the traffic, is sent 1,000 cycles after it starts, because writes held for
       write-back credits can fill the request limit with too few reads to take the last
       trackers. The test prints what the ports show of used-up resources (see Resource use) and
       the cycles with every tracker busy (``trk_free`` all zero), and fails unless there was such
       a cycle, a request was returned for a full tracker pool, every write-back entry was seen
       busy and a miss was returned for a full set. Quiescent checks after each phase, memory check at
       the end
   * - ``corner_set_all_held``
     - full
     - 16 read misses to one set with R held, then a 17th: exactly 16 ARs until a fill returns
   * - ``corner_wb_read_race``
     - small
     - a write and a read miss to one line, in both orders, 0 to 6 cycles apart, with the line
       uncached, cached clean, or written by the stash port. The read returns the old or the new
       data, and a read after the completion returns the new data
   * - ``corner_read_wb_buffer``
     - small
     - reads of a dirty victim and of an invalidated line while their writes sit in the
       write-back buffer (W held), with 70% response backpressure and a one-cycle B. No AR is sent
       while the entry holds the line, and the data is correct. A read behind a partial
       write-around sends no AR before the B
   * - ``corner_stash_evict``
     - small
     - full and partial stashes to a line whose dirty eviction is in flight: no completion until the
       write-back is done, the evicted data in memory once, one hint for a full-line stash and none
       for a partial one
   * - ``corner_mask_shrink``
     - small
     - dirty lines of a partition hit and written while its mask shrinks to half and then to one
       way. Resident lines stay in place, and later misses evict at most the one line in the
       remaining way
   * - ``corner_same_set_pairs``
     - full
     - at distances of 1 to 5 cycles: a write hit then a miss that evicts the written line, two
       misses (both lines stay resident), a miss then a read of its dirty victim
   * - ``corner_credit_cycling``
     - small
     - 1,500 partial, full and stash writes to lines of one data bank, all WB and ST credits in use,
       every line compared with the test's own record at the end
   * - ``corner_last_resource``
     - small
     - a miss with a dirty victim right behind the operation that takes the last write-back entry,
       or the last tracker, with a hit to the same set behind it
   * - ``corner_fill_interleave``
     - full
     - 3,000 streamed misses, first beats of every ready ID before any second beat, R held and
       released in bursts, at least 16 bursts in flight at once
   * - ``corner_ecc_poison``
     - small
     - double-bit error injected into word 0, with ``INJECT`` polled until clear (see Injection
       polling), a partial write to words 1 to 7, reads return POISON with good words 1 to 7,
       counters, log and interrupt, eviction writes the line with good words 1 to 7, a full write
       repairs it
   * - ``review_part_full_wb_full``
     - small
     - with every write-back entry held, a partial then a full write to one uncached line in the WB
       class. The line and memory end with the full write
   * - ``review_poll_wb_line``
     - small
     - readers keep polling a line whose dirty copy waits for its B in the write-back buffer while a
       write to the line arrives. The write completes while the polling goes on (within 10,000
       cycles of polling, the length of the test)
   * - ``review_maint_clean_done``
     - small
     - clean of all lines with W held. ``DONE`` stays clear for 200 polls, and when ``DONE`` is
       seen, every cleaned line is already in the memory image
   * - ``credits_classes``
     - small
     - every tracker busy and the RD class exhausted while full-line writes still complete and their
       victims reach memory. A misrouted read, write and stash with the check on (ERR, zero data,
       count, log, interrupt, nothing in memory) and off (served), and reserved opcodes on both
       ports. All credits are back at the end
   * - ``stash_modes``
     - small
     - hit, full-line miss and partial miss in each stash mode with memory writes and hints
       counted, write-through at the maximum occupancy in mode off, allocation that ignores
       no-allocate, equal hints merged while the hint channel stalls, 40 hints into a stalled
       queue (8 dropped and counted, 32 delivered)
   * - ``axi_errors``
     - small
     - RRESP error with three merged readers (ERR, zero data, count, log, interrupt, the line read
       from memory again afterwards), BRESP error on an invalidate (``WR_ERR``, count, log, the
       memory keeps its old data)
   * - ``axi_bready_after_reset``
     - small
     - two resets of 3 and 4 cycles. ``o_axi_bready`` must be low in the first cycle after each and
       high in each of the 15 cycles after that
   * - ``axi_comb_paths``
     - full, small
     - random reads, writes and stashes with backpressure, reordering and interleaved R. In each
       of 4,000 cycles every AXI input is changed alone between the clock edges, to every other
       value for the narrow inputs, and every AXI output is compared with its value before the
       change. The input is restored before the next edge, the trials per input are printed, and
       the test fails if any input got none
   * - ``corner_r_stage``
     - full, small
     - scripted R beat orders through the R input stage: burst ``k+1`` of one ID back to back, or
       with other IDs between its beats, while the readers of burst ``k`` hold the fill buffer on a
       stalled response channel; the beats ``k0 j0 k1 e0 e1 j1`` in consecutive cycles with
       SLVERR on ``e0`` alone (``e`` reads ERR with zero data, ``k`` and ``j`` read OK); every read
       ID in use with first beats ahead of second beats. Every read returns its own line, and
       ``RREADY`` falls only in the cycle after a beat was taken
   * - ``axi_id_rotation``
     - full, small
     - ``ARID`` of every AR against the AR count since reset across two wraps. The memory holds
       the bursts of one ID, and the AR stream must stop at the AR that would pass that ID's limit
       of reads while the other IDs are answered, and go on after the first held burst's last beat.
       A wrap with SLVERR on every third burst and bursts answered out of order (the read error
       count must follow). A reset with reads in flight and an AR waiting with ``ARREADY`` low,
       after which the rotation starts again at ID 0. Every read returns its line, or ERR with
       zero data
   * - ``reset_partial``
     - full, small
     - a reset cut into each kind of transfer: a core write and a stash whose beat 1 is offered in
       the first reset cycle, a read response after beat 0 with beat 1 due or held by ready low,
       and a read request presented in that cycle. After the walk the first write installs its
       own data and the first read, with the same tag, returns the memory line with no stray
       beat. APB reads and writes whose access phase spans the reset or begins in it complete in
       the second cycle after it, reads with the reset value and writes as if set up in the first
       cycle after it
   * - ``registers``
     - small
     - reset value of every register and partition entry, read-write fields with all-ones,
       zero and a pattern, staging applied only by the commit, undecoded addresses, writes to
       read-only registers, partial strobes, a second maintenance command while one runs, the four
       maintenance kinds under traffic, exact occupancy after invalidates without traffic,
       single-bit data error, tag parity error on a clean and on a dirty line
   * - ``p1_line_sleeper``
     - small
     - a full-line write, a partial write, a fifth read and a full-line stash, each returned with
       ``RET_LINE_BUSY`` by the tracker of a no-allocate read whose R is held, while younger reads,
       writes and stashes of the line keep arriving. The request is returned at least once, no
       younger operation of the line issues between its return and its replay, and it commits
       within the wake bound below
   * - ``p2_set_sleeper``
     - small
     - every way of a set held by read misses, R held and then slow (60-cycle latency, half of the
       R cycles stalled). A full-line write, a read, a full-line stash and a read are each returned
       with ``RET_SET_FULL`` while younger read misses, full-line writes and stashes of the set keep
       arriving. No younger operation allocates a way of the set while it waits, and it commits
       within the wake bound below
   * - ``cex_class_order``, ``cex_late_forward``, ``cex_reserve``, ``cex_line_order``,
       ``cex_set_order``, ``cex_wake_from_issue``, ``cex_reserve_counts_p4``, ``cex_window``,
       ``cex_window_depth``
     - small
     - each replays at the ports the protocol model counterexample of the same name (protocol
       model note, section "Counterexamples and the rules that fixed them"), with the checker's
       data, order and bound checks
   * - ``cex_single_reservation``
     - small
     - the case of the open finding in the protocol model note. Two write-back entries wait
       3,000 cycles for B and two are held. A full-line write W to a no-allocate line B is
       returned with ``RET_WB_FULL``, a no-allocate read of B waits 2,000 cycles for R, one B is
       released and W sleeps with ``RET_LINE_BUSY``. A read R with a dirty victim is returned with
       ``RET_WB_FULL`` while partial writes to its line arrive one per completion (``ARB_WEIGHT``
       0x11F1, B after 20 cycles). Both sleeps must be seen, R may lose at most two returns to
       younger requests that took an entry, and it must be answered before the fill of B
   * - ``stash_mode_accept``
     - small
     - full-line stash misses accepted in one stash mode sleep on the tracker of a no-allocate
       read of their line while ``CTRL.STASH_MODE`` is changed, for six pairs of modes.
       Allocation, write-through, the later memory read and the hint follow the mode at
       acceptance
   * - ``credit_return``
     - small
     - eight read hits with every response held, which all commit and return their RD credits
       before any response is taken. Then eight full-line write hits with completions held, and
       eight stash hits with stash completions held. All commit, no WB (ST) credit comes back
       ahead of its completion, and requests of the other classes complete meanwhile
   * - ``arb_weights``
     - small
     - read, full-line write and stash hits keep the RD, WB and ST classes waiting, and
       back-to-back maintenance walks keep the MT class waiting. In the middle of each walk (24
       cycles left out at each end) the picks of each class are counted from the commit record,
       after one settling walk, over at least 2,000 cycles for each ``ARB_WEIGHT`` of 0x1111,
       0x2112, 0x0000 (weights of 0 count as 1) and 0x1112. Each class must be within 0.04 of its
       share of the weights, at 0.9 picks per cycle or more
   * - ``perf_read_hits``
     - full
     - 4,096 lines warmed, then random read hits with no backpressure for 20,000 cycles after a
       1,000-cycle warm-up: lines per cycle on the response channel, at least 0.45
   * - ``perf_stream_miss``
     - full
     - streaming read misses, memory at a fixed 100-cycle latency with no stalls, 20,000 cycles
       after a 2,000-cycle warm-up: lines per cycle on AXI R, at least 0.40
   * - ``perf_stream_slices``
     - full
     - one stream of read misses per slice ID and start, each after its own reset with
       ``i_slice_id`` set for it: the lines of that slice in increasing order from the first one
       at or above the start line, four reads queued at the core port from the first cycle after
       reset, memory at a fixed 100-cycle latency in AR order with no stalls. Lines per cycle on
       AXI R over 20,000 cycles after a 3,000-cycle warm-up, at least 0.40 for every stream. The
       streams are slice 26 from line 0x213c82da, slice 11 from line 0x24bb760f, slices 22 and 13
       (to which those two lines hash) from the same lines, slice 2 from line 0x3219ed14e6, the
       testbench slice 9 from line 0x4000000, and four other slices with starts drawn from the
       seed. Every stream is printed with its rate, and the minimum and mean at the end. On the
       RTL before the read ID rotation, slices 26, 11 and 2 gave 0.333, 0.399 and 0.333 lines
       per cycle
   * - ``perf_isolation``
     - full
     - partition B with ways 0 to 3 and 6,144 lines (384 KiB, 3 per set) and 16 reads
       outstanding, partition A with the other 12 ways streaming misses with 96 reads
       outstanding, memory at 100 cycles. B's hit rate and mean read latency
       over 20,000 cycles after a 1,000-cycle warm-up, alone and with A. Each of B's reads answered
       in the window is counted once, as a miss when the reference model saw no tag hit or an AR
       of its line was in flight between its acceptance and its response, so reads in flight at
       the window edges cannot skew the rate. With A the rate must be at least 95% of B alone
   * - ``maint_bound``
     - full
     - clean and invalidate, by range and by partition, each under random traffic on the core,
       stash, hint and AXI ports (24 requests outstanding, 20% backpressure, memory at 100 cycles
       for reads and 50 for writes with up to 50 more) with the reset weights. The cycles from the
       command write to the first ``MAINT_STATUS`` read showing ``DONE`` are held to the bound
       that the checker computes (see the reference model note, Maintenance bound)
   * - ``part_mode_changes``
     - small, 2 seeds
     - thirteen changes under traffic, none drained: way mask set, shrunk to one way and moved to
       disjoint ways, quota set and lowered below the occupancy, enforcement mode off, way mask
       and quota, no-allocate set and cleared, stash mode off, LLC only and LLC plus hint. A
       quiescent check and a read of every ``OCC`` register after each change
   * - ``stash_quota_hints``
     - small
     - full-line stash misses to a partition at and over its maximum in way-mask and in quota
       mode are written through once, with no hint and the occupancy unchanged. A read sent as
       soon as each hint arrives hits with the stash data and sends no AR. 2,000 requests with
       hints run to their end while the hint channel is held, the queue drops and counts, and at
       most 32 hints come out after the release
   * - ``ingress_starvation``
     - small
     - ``ARB_WEIGHT`` 0xFFF1 with reads, full-line writes and stashes that hit on distinct lines,
       for 20,000 cycles. From each request's acceptance to its first commit record less four
       cycles, every wait must be at most the issue bound of 163 eligible cycles plus 4 cycles that
       we allow from acceptance to the first eligible cycle, and some reads must wait more than 128
       cycles
   * - ``maint_bound_urgent``
     - small
     - as ``ingress_starvation``, with back-to-back maintenance walks that keep the MT class
       waiting as well. The checker holds each walk to the completion bound
   * - ``victim_quota``
     - small, full
     - twelve cases, each in a set of its own and with partitions A and B of its own: A fills the
       low half of the ways and B the high half with dirty lines, the case sets their minimum and
       maximum, the lines that the rule must spare are hit, and one full-line write miss follows.
       The line written back on AXI, the ``OCC`` registers of A, B and the requester, and which
       lines still hit must follow the victim tiers and the enforcement modes (see Victim cases)
   * - ``maint_range_edges``
     - small
     - clean, then invalidate, by a range whose first and last lines have a line of this slice
       right outside them, with offset bits 5:0 of both range registers nonzero. Right after each
       start the range registers and ``MAINT_CMD`` are rewritten and a second start is refused.
       Lines at both edges and inside are written back once per command, lines outside are left
       alone, the clean keeps every line and the invalidate drops the range, ``OCC``, ``BUSY``,
       ``DONE`` (cleared by the next start) and ``IRQ_STATUS.MAINT_DONE``
   * - ``maint_held_way``
     - small
     - an invalidate by range over a dirty line and a line whose read miss holds its way with R
       held: ``BUSY`` stays set for 600 cycles while the dirty line is written back, the read is
       answered once R is released, and the command then completes with the filled line dropped
       (a later read misses, ``OCC`` 0)
   * - ``part_commit_atomic``
     - small
     - 3,000 reads and writes of one partition over three times as many lines of one set as it has
       ways, with 10% backpressure, while its entry alternates, with 0 to 16 idle cycles after
       each change, between the low half of the ways with allocation and the high half with
       no-allocate. The checker takes every allocation near a commit against one whole entry,
       and at the end ``OCC`` is at most the half of the ways
   * - ``stash_hit_hints``
     - small
     - in each stash mode including the reserved mode 3, partial stash hits and full-line stash
       misses, with ``i_sreq_hint`` set and clear, and a partial miss. The test checks hints only
       in modes 2 and 3 and only when asked for, a partial hit merged without memory traffic, and
       allocation in modes 1 to 3 and write-through in mode 0
   * - ``hint_queue_edge``
     - small
     - with the hint channel held and 32 distinct hints queued, a stash hit with a hint, new or equal
       to the head, while the hint ready is raised for one cycle one cycle before, in or one cycle
       after the release of the stash's ST slot, three rounds of the six cases (see Hint queue
       edge). After the channel is released every hint is counted, and ``HINT_DROP_COUNT`` must
       rise by the drops that the rules give
   * - ``in_priority``
     - small
     - 48 read misses to set 0 fail with an RRESP error while reads, full-line writes and stashes
       keep the RD, WB and ST classes waiting on sets of the other tag and data banks, with
       ``ARB_WEIGHT`` 0xFFFF for the first 24. For the other 24 the weights are 0xFFF1, and each
       failed fill is held while 16 reads sent together with its AR wait, and released 100 to 179
       cycles later, so that it meets reads that turn urgent. Then 32 more failed fills, each
       released as 15 sleeping reads turn urgent in the same cycle (see Class IN priority). At
       most two picks of other classes between the acceptance of each ``OP_FILL_ERR`` operation
       by ingress and its pick, at least half of the operations must arrive while the other
       classes were picked in 15 of the 20 cycles before, and at least two of the last 32 must
       arrive while three or more reads are urgent
   * - ``victim_tiers_traffic``
     - small, 2 seeds
     - five partitions in modes off, way mask, quota and 3, with minimums and maximums that put
       lines in every tier, random reads, writes and stashes over more than twice as many lines per
       set as ways with 20% backpressure and jittered memory latency. Four phases with new entries,
       each with an invalidate by partition and one more entry change under the traffic. The
       checker takes every allocation against the tiers (see Victim tiers under traffic), and at
       least 10 victims of each tier and of quota requesters at their maximum, and 20 for
       requesters of each mode, must be checked. A fifth phase gives three partitions a minimum
       of 65535 and most of the traffic, and two a minimum of 0, so that most sets hold only lines
       of the last tier and the others hold a line that must go first (see Victim tiers under
       traffic)
   * - ``trk_commit_load``
     - small, full
     - one read miss per tracker with R held (exactly ``TRACKERS`` ARs and reads in flight), four
       readers on 8 of the lines, a fifth reader and 8 misses past the pool (``RET_TRK_FULL``
       seen), then the fills interleaved and reordered, with one more read of each line sent as
       soon as the first R beat of its fill is seen. Every line is read from memory exactly once,
       and at least one read must merge, or be returned, within 8 cycles after the last R beat of
       its fill. Then bursts of 96 requests of each
       kind (read, full and partial write, full and partial stash, reserved core opcode, read and
       reserved stash opcodes, misrouted read, write and stash) back to back, without and then with
       60% backpressure on responses and completions. Each class must return exactly one credit
       per request, and the checker's credit rule holds throughout (see Credit returns). Between
       the two parts, ten rounds of write-back entry frees (see Write-back entries freed together)
   * - ``data_slot_enables``
     - small
     - six rounds of partial, then full-line, then partial writes and stashes over the same lines,
       each step with every WB and ST slot taken at once (see Write data slots). Full-line writes
       and stashes carry byte enables of all ones, all zeros or random. Every line is read back
       after each step, and at least 4 full-line writes of each class must hit, allocate and go
       through to memory, and 4 partial writes of each class must hit and go around
   * - ``part_no_allocation``
     - small
     - ten partition entries, each with a read, a full-line write and a full-line stash (stash mode
       LLC only) missing in a set of their own: empty mask in way-mask, quota and mode 3,
       no-allocate in way-mask, quota and off, a maximum of 0 in quota and way-mask mode, and two
       entries that must allocate. Each line is read again by a no-allocate partition, and a line
       must hit exactly when the specification has its miss allocate. A write or stash that did not
       allocate must have reached memory once, and ``OCC`` must grow by the allocations
   * - ``data_fill_order``
     - small
     - twelve rounds in which every tracker takes a read miss with a dirty victim to the four sets
       of data bank 1 with R held, readers merge into half of them and a partial write and a
       full-line stash wait behind them, then every fill is released at once, in random ID order
       and with first beats ahead of second beats in every other round, with 0%, 30% or 60%
       response backpressure. Then 24 rounds of one miss with a dirty victim behind 2 to 4 read
       hits of the bank whose responses are held, released 40 to 47 cycles later. Every line is
       read back after each round, and at least 24 tracker closes must come within 2 cycles of
       the close before
   * - ``quota_set_limit``
     - small, full
     - a quota partition held at its maximum sends read misses into a set of its own lines and
       those of a partition over its maximum, into a set with no line of its own (full, then with
       one way invalidated), and into a set whose only own line is held by its own first miss
       with R held. The write-backs, the ARs, ``OCC`` and later hits and misses must follow the
       quota rule (see Quota at the set limit)
   * - ``one_credit_slots``
     - one_credit
     - one WB and one ST credit. 48 writes and 48 stashes (full and partial, hits and misses) sent
       back to back with reads, then eight rounds of 8 each with beat 0 presented 1, 3 or 9 cycles
       ahead of its request, with it, or 1, 3, 8 or 41 cycles after its acceptance, then 32 each
       with 60% idle cycles on the write-data channels and 30% backpressure on responses and
       completions. In every phase each class must have exactly one acceptance, commit, slot
       release and credit per request, and ``o_cwd_ready`` (``o_swd_ready``) must stay low while
       no accepted write waits for data. With one class's completions held for 200 cycles, exactly
       one of its requests is accepted and commits, no credit of the class comes back, and the other
       class and the reads go on. Three resets (a write waiting for its data, completions held,
       random traffic with data ahead of its request), each followed by a write and a stash queued
       in the first cycle after reset, which must be accepted in the cycle after the first credit
       of their class, and one returned credit each (see One credit per write class)
   * - ``part_mask_high_ways``
     - small
     - way masks with bits at or above ``WAYS``, set through the partition registers while three
       other partitions, whose masks also carry such bits, run random traffic with 20%
       backpressure on sets of their own. A read, a full-line write, a partial write and a
       full-line stash miss with a mask of bits 4 to 15 in way-mask, quota and mode 3, of bit 4
       alone in way-mask mode, of bit 15 alone in quota mode, and of bits 4 to 15 or bit 4 in mode
       off. Misses of masks with one way below
       ``WAYS`` and bits above, in way-mask, quota, mode 3 and quota at a maximum of 1, into a set
       whose other ways another partition holds, and misses in mode off into an empty set. Then 40
       changes of one partition's entry among such masks and modes under its own traffic (see Way
       mask bits at or above WAYS)
   * - ``hint_staged``
     - small, full
     - with the hint channel held, full-line and partial stashes with hints to 42 line and core
       pairs in four groups, each sent back to back: pairs 0 to 23 with repeats back to back and
       spread out, ten more pairs of which eight fit and two are dropped with both their stashes,
       and new pairs, dropped and counted every time, among repeats of queued pairs, which merge
       although the queue is full. Core reads complete and every ST credit comes back while the
       channel is held. ``HINT_DROP_COUNT`` must rise by 28 and ``IRQ_STATUS.HINT_DROP`` be set,
       and after the release 32 hints come out, each pair at most once and the groups in order.
       Then 1,500 stashes at full rate over 12 pairs, each repeating the pair before it half of
       the time, with the hint ready always high and then low in 60% of cycles. No hint is
       dropped, some merge, and the last release of every pair is followed by a hint for it. Then
       1,500 stashes over all pairs with the ready high in one cycle of twenty, which must drop
       hints, some in a cycle in which the head left. Five resets while hints are queued and in
       flight, in the cycle of an ST slot release or 0 to 3 cycles after it, each followed by a
       read of ``HINT_DROP_COUNT`` (0) in the first cycle after reset and a stash accepted in the
       cycle after its first credit, whose hint must be the only one (see Hints at any queue
       delay)
   * - ``ingress_back_to_back``
     - small, full
     - core and stash requests queued in thousands, so that each port presents one in every cycle
       that a credit allows, over a set with two lines more than ways and six lines in sets of the
       other tag and data banks: reads, full and partial writes, full and partial stashes with and
       without hints, reserved opcodes on both ports, stash reads, misrouted reads and stashes,
       each on the line of the request before half of the time. Each line is written by core
       writes only, by stashes only or by both, with memory at 20 to 50 cycles and read data
       reordered and interleaved. Bursts with every ready high, into two lines, and with 30%
       backpressure on responses, completions and hints, then three resets in mid-burst, each
       followed by a read or write and two stashes of one line queued in the first cycle after
       reset and accepted in the cycle after the first credit. Every request must get its status
       (ERR for the illegal and misrouted ones), every line of one writing class must read back
       its last write in request order, every class must run out of credits, both ports must take
       a request in the same cycle, reads must merge into trackers and requests must be returned
       for a busy line

Victim cases
------------

The interface specification (section "Victim choice") takes the victim from the lowest tier of
the candidate ways: invalid ways, then lines whose owner is over its maximum, then lines whose
owner is above its minimum, then the rest. Within a tier RRIP takes the lowest-numbered way with
the highest RRPV, and a hit sets the RRPV of its way to 0. ``victim_quota`` hits the lines that
the rule must spare, so that RRIP alone would take them last, and a wrong tier shows as the wrong
line written back. The first case, with both partitions in one tier, shows that the hits alone do
steer the victim. The hits come from a no-allocate partition of their own, which also reads every
line at the end of each case, so these reads never allocate. The requester R is a third partition
shared by the cases, so its ``OCC`` is compared by difference.

.. list-table::
   :header-rows: 1

   * - Case
     - A (low ways)
     - B (high ways)
     - Requester
     - Victim
   * - same tier
     - above minimum, hit
     - above minimum
     - way mask, all ways
     - B
   * - over maximum, way mask
     - over maximum, hit
     - above minimum
     - way mask, all ways
     - A
   * - over maximum, mode off
     - over maximum, hit
     - above minimum
     - mode off, mask of B's ways (ignored)
     - A
   * - over maximum outside the mask
     - over maximum, hit
     - above minimum
     - way mask, B's ways
     - B
   * - under minimum
     - above minimum, hit
     - under minimum
     - quota, all ways, under its maximum
     - A
   * - at minimum
     - above minimum, hit
     - at minimum
     - mode off
     - A
   * - over maximum against under minimum
     - over maximum, hit
     - under minimum
     - quota, all ways, under its maximum
     - A
   * - requester at maximum, quota
     - at maximum, hit
     - over maximum
     - A in quota mode, all ways
     - A (own lines only)
   * - requester at maximum, mode 3
     - at maximum, hit
     - over maximum
     - A in mode 3 (acts as quota)
     - A
   * - requester at maximum, way mask
     - at maximum, hit
     - over maximum
     - A in way-mask mode
     - B
   * - requester at maximum without own lines
     - over maximum
     - above minimum
     - quota, maximum 0, no line in the set
     - none, written through
   * - empty mask
     - over maximum
     - above minimum
     - way mask 0
     - none, written through

Quota at the set limit
----------------------

The interface specification (sections "Partitions" and "Victim choice") lets a partition in quota
mode whose occupancy is at or over its maximum replace only its own lines. Without an own line
among the candidate ways the miss does not allocate and is still served. When every own line of
the set is held by an open tracker, the miss sleeps until a tracker closes and then
chooses again. ``quota_set_limit`` puts partition A in quota mode with its maximum equal to its
occupancy, waits for the flags to settle, and sends its misses one at a time into three sets:

- Own lines. A holds the low half of the ways and B the high half, both with dirty lines. B is over
  its maximum and A's lines are hit first, so that the tiers and RRIP alone would take a line of
  B. Each of ``2 x WAYS`` read misses of A must write back exactly one line that A still held and
  no line of B. A write hit then makes the new line dirty, so that its own eviction shows as well.
  At the end the lines that A still holds hit, those it replaced miss, every line of B hits and
  ``OCC`` of A stays at its maximum.
- No own line. B fills the set and A holds its maximum in another set. Two lines are each read
  twice by A, and each read must go to memory. A full-line write is written through and a partial
  write around, each reaching memory once, and no line of B is written back. After one line of B
  is invalidated, a read of A must still not allocate, because an invalid way is a candidate but
  not a line of A.
- Held own line. A holds one way and B the others. A's first miss replaces A's line with R held,
  so that its tracker keeps the way. A second miss of A to the set must send no AR in the next 400
  cycles. Once R is released, its AR must come after the last R beat of the first fill, it must be
  answered after the first read, and it must then have replaced the first line, with every line
  of B still present.

Hits and misses are read by a no-allocate observer partition, whose misses show as ARs and leave
the set unchanged. The checker takes every allocation against the tiers and the own-line rule as
in the other tests.

One credit per write class
--------------------------

With ``WB_CREDITS`` and ``ST_CREDITS`` of 1 (configuration ``one_credit``), a class has one write
in flight, and its next request waits for the credit, which comes back only once the completion
has been taken and the slot has been released (interface specification, section "Credits"). The
checker holds every credit to that rule and every slot release to its write in every cycle, as in
the other configurations. The credit tests ``credit_return``, ``credits_classes``,
``corner_credit_cycling`` and ``data_slot_enables`` and seed 1 of ``random_traffic`` run in this
configuration as well. ``credit_return``, ``credits_classes`` and ``data_slot_enables`` take
their counts from the configured credits, so that they reach the same checks with one credit per
class. ``credit_return`` holds ``min(8, WB_CREDITS)`` write hits and ``min(8, ST_CREDITS)`` stash
hits, ``credits_classes`` sends ``3 x WB_CREDITS`` full-line writes to one set, or ``WAYS`` more
where that would not exceed ``WAYS``, and ``data_slot_enables`` rotates its hit and miss targets
over 18 rounds instead of six when a class has fewer than four credits. At the default credits
their stimulus is unchanged.

``one_credit_slots`` follows each write class at the ports and at the slot release of
``awl_data``. The specification (section "Writes") lets the beats of a write be sent in the cycle
its request is accepted or later, and keeps ``o_cwd_ready`` low while no accepted write is waiting
for data. The BFMs can present beat 0 a given number of cycles ahead of its request
(``wd_lead``), so that the slice must hold the beat back, or hold it back for a given number of
cycles after the acceptance (``wd_lag``). A ready that is high while no accepted write waits, other
than in the cycle of an acceptance, fails the test, and a beat taken before its request fails the
BFM. The test prints, for each phase and class, the cycles in which data waited ahead of its
request or was stalled, the completions that came before the write's data, and the cycles from
the later of the completion and the slot release to the credit. The specification gives no figure
for that delay, so it is only printed.

After each reset the first write and stash are queued in the first cycle after reset, before the
tag walk ends. Each must be accepted in the cycle after the first credit of its class, and once
they have completed, exactly two credits of each class must have come back since the reset, the
initial one and the one returned.

Way mask bits at or above WAYS
------------------------------

The partition rules (interface specification, section "Partitions") ignore way-mask bits at or
above ``WAYS``. A mask with no bit set below ``WAYS`` is an empty mask, so a miss in way-mask or
quota mode does not allocate and is served as for an empty mask. A mask with bits on both sides
allocates only into its ways below ``WAYS``, and in mode off the mask is ignored. The model already
follows the rule, because it takes the mask only for ways below ``WAYS`` when it checks an
allocation, a victim and a miss without allocation.

``part_mask_high_ways`` runs at 4 ways. Each case gives a fresh partition its entry through
``PART_SEL``, ``PART_MASK``, ``PART_CFG`` and ``PART_COMMIT`` while partitions 1 to 3 keep sets
12 to 15 busy, and reads ``PART_MASK`` back with all 16 bits. The cases and their outcomes at the
ports are these:

.. list-table::
   :header-rows: 1

   * - Mask
     - Mode
     - Outcome
   * - bits 4 to 15
     - way mask, quota, mode 3
     - no allocation: the writes reach memory once, every line misses again, ``OCC`` unchanged
   * - bit 4 alone, bit 15 alone
     - way mask for bit 4, quota for bit 15
     - no allocation, as above
   * - bits 4 to 15, bit 4
     - off
     - the read, the full-line write and the stash allocate and hit afterwards
   * - one way below ``WAYS`` and bits above
     - way mask, quota, mode 3, quota at a maximum of 1
     - ``2 x WAYS`` misses sent one at a time each replace the partition's previous line in that
       way. Only the last one hits, the lines of the partition that holds the other ways all hit,
       and ``OCC`` is 1
   * - way 1 and bits 4 to 15
     - off
     - ``WAYS`` misses into an empty set fill every way, ``OCC`` is ``WAYS``

Hint queue edge
---------------

The interface specification (section "Stashes") decides the two cases in the cycle the head
leaves: a new hint that finds 32 queued is dropped and counted even when the head leaves, and a
new hint equal to the leaving head is merged and not sent again. The ports do not show the cycle
in which a hint joins the queue. The partition and stash notes (section "Hint queue") place it in
the cycle in which ``awl_data`` releases the stash's ST slot (``o_slot_release``), whose slot
read comes in the cycle before (interface specification, section "Data banks"). The testbench
reads these unit ports and, when a test arms it, raises ``i_hint_ready`` for one cycle at an
offset of -1, 0 or +1 from the release. The test checks that the ready fell in the intended cycle.

.. list-table::
   :header-rows: 1

   * - Offset
     - New hint
     - Hint equal to the head
   * - -1
     - queued and sent once
     - queued again and sent a second time
   * - 0
     - dropped and counted
     - merged, sent once
   * - +1
     - dropped and counted
     - merged, sent once

The offsets are counted from the release, so a design that makes the queue's decision later
than the release keeps to the specification and still fails this test. The checker does not
depend on that cycle (see Hints at any queue delay).

Hints at any queue delay
------------------------

The checker keeps a model of the queue in every test. A stash that wrote the line with a hint
asked for in mode LLC plus hint leaves its hint pending on its ST slot until the slot's release.
The specification places the queue's decision only after the stash's data is in the bank, so the
model keeps one queue for each delay of 0 to 3 cycles from the release to that decision, the same
delay for every hint. In each queue the hint is merged, dropped or appended against the queue as
it stands at the start of the cycle of the decision, and then the head taken in that cycle leaves.
A delay is ruled out when the slice contradicts its queue: a hint sent that is not its head, a
read of ``HINT_DROP_COUNT`` while the slice is quiet and no hint is pending that differs from its
drops, or a hint still queued at a quiescent point. The check fails only when no delay is left,
and the summary prints the delays left and the first contradiction of each other one. On the
current RTL a hint with the channel ready is sent in the cycle after its release, which rules out
delays 2 and 3 at the first hint, and ``hint_queue_edge`` and ``hint_staged`` rule out delay 1.

``hint_staged`` also checks hints without the model. A pair sent again must have had a release
after the earlier send, less the longest delay, that no other send has used, and its phases are
built so that their outcome does not depend on the delay: a held channel, a pool of 12 pairs that
can never fill the queue, and resets, after which only hints of stashes accepted after the reset
may come.

Class IN priority
-----------------

The issue rules give class IN priority over every other class, including urgent entries. A class
IN operation (``OP_FILL_ERR``) is taken by ingress from ``awl_mshr`` on ``o_in_valid`` and
``i_in_ready``, which the testbench reads, and shows in the commit record five cycles after its
pick (pick, then P0 to P4). ``in_priority`` keeps every other operation away from the line, the
tag bank and the data bank of the class IN operation, so that nothing in the issue rules can hold
it once it is eligible. Every commit of another class that comes at least six cycles after the
acceptance and before the class IN commit was picked after the acceptance. The specification gives
no figure for the cycles from acceptance to the first eligible cycle, so we allow two such picks.
Without the priority an operation waits for the current class to use its weight of 15, or for the
urgent reads of weight 1.

Those urgent reads turn urgent one at a time, because they are accepted one per cycle, and each is
picked in the cycle it turns urgent, so at most one is ever waiting and two picks of slack hide
it. The last 32 operations therefore meet reads that turn urgent in the same cycle. Urgency counts
eligible cycles, so reads that become eligible together and are not picked reach it together.
Fifteen no-allocate read misses are returned with ``RET_TRK_FULL`` while every tracker is held,
and the first tracker close wakes them all. A fifth reader of a line whose R is held is sent ahead
of them, returned with ``RET_LINE_BUSY``, and woken by every write-back entry free, which
no-allocate write-throughs on the WB class give every few cycles. As the oldest woken read it
takes the picks that the RD class gets at weight 1 (``ARB_WEIGHT`` 0xFFF1), so the sleepers wait
past the threshold together. The R of the failing read is held for its line alone and released
124 to 155 cycles after the other fills, one cycle later in each round. The first tracker close
comes about 8 cycles after the release of the other fills, and the failed fill is accepted about 8
cycles after its R, so the acceptances sweep the cycle in which the sleepers turn urgent. An
earlier version released it 96 to 127 cycles after the other fills, and every acceptance then came
before that cycle (no operation met an urgent read). For each operation the test
counts the sleepers not picked since the wake, once 130 cycles have passed since it (the threshold
and two cycles to the first eligible cycle), and fails unless at least two operations met three
or more.

Victim tiers under traffic
--------------------------

The checker takes every allocation against the victim tiers, in every test. Before the model's
view of the set changes, the candidates are the ways that the requester's mode and live mask
allow, less every way that may still be held by a tracker. A way counts as possibly held when a
tracker installed into it in the last 8 cycles or showed busy on the tracker free vector in the
last 8 cycles, and the victim must not be a way whose tracker has shown busy for all of the last 8
cycles. The tier of a way comes from its owner's occupancy and the owner's live minimum and
maximum. Because the flags that victim choice uses are registered from the counters and
operations in the pipeline decide with older flags, the victim is accepted when it lies in the
lowest tier among the candidates for the occupancy of any of the last 8 cycles. A quota requester
at or over its maximum in all of those cycles must replace one of its own lines. The check is
skipped, and counted as skipped, within 8 cycles of a table commit of the requester or of an owner
in the set, for a quota requester that crossed its maximum in the window, and for a set with a tag
parity error. RRIP order within a tier is not checked, because the model does not keep RRPV.

A victim in the last tier needs a set in which every candidate is a line whose owner is at or under
its minimum. With five partitions sharing the sets that is rare, and seed 1 of
``victim_tiers_traffic`` checked 9 such victims in four phases, against a floor of 10, with no
tier error. The design did not refuse or misplace any of them, so the stimulus was short, and the
fifth phase was added. It checked 827 and 868 victims of that tier in seeds 1 and 2.

Write data slots
----------------

A full-line write or stash replaces every byte of its line whatever its byte enables, and a partial
one replaces only its enabled bytes (interface specification, section "Writes"). The data of a
write waits in a slot of its class until the data bank has taken it, and a slot serves one write
after another. The ports do not show which slot a write takes, so ``data_slot_enables`` takes every
slot of the class in each step: it holds the completions (``cmp_stall_pct`` 100) until the BFM has
sent every request and holds no credit, and releases them then. Because a write's credit comes back
only after its completion, each of the ``WB_CREDITS`` (``ST_CREDITS``) writes of the step then sits
in a slot of its own, and every write of the next step takes a slot whose last write was of the
other kind. The test compares each read with what it wrote, and the checker compares every read
and every write-back with the model. Full-line writes are sent with byte enables of all ones, all
zeros and random bytes in turn, through the BFM knob ``full_be_as_given``.

Write-back entries freed together
---------------------------------

An entry is freed once its B has arrived and no forward from it is left (interface specification,
section "Trackers, write-back entries and memory"), and a read that waits for a write-around sends
its AR only after that. ``trk_commit_load`` takes every entry with B held, half by full-line
write-throughs, from which reads then forward with the responses held, and half by partial
write-arounds, on which reads then wait, and two more full-line writes sleep for an entry. B is
then released while read misses take trackers, and the responses are released between 5 cycles
before and 4 cycles after it, round by round, so that a forward is read out in the cycle of
another entry's B. The test reads ``wb_free`` and fails unless entries were freed in consecutive
cycles at least once per round, two entries in one cycle at least once, and a tracker was
allocated within 2 cycles of a free. After each round every line has been written to memory once,
each write-around line read from memory once, and every entry is free. At the end, with B held,
exactly ``WB_ENTRIES`` of ``WB_ENTRIES + 2`` write-throughs reach AXI.

Credit returns
--------------

The checker holds every credit return to the interface specification, section "Credits", in every
test. A read's credit is due once the read has committed, or has been answered when it was
misrouted or illegal. A write's or stash's credit is due once its completion has been taken and its
data has left the ingress buffer. The ports do not show the second event, so the checker takes it
from the write-data slot: the commit record names the class and slot of the write (``op.cls``,
``op.slot``), and ``awl_data`` releases that slot once the data is in a bank or the write-back
buffer (``o_slot_release``, interface specification, section "Data banks"). A misrouted or illegal
write never commits and takes no slot, so its completion alone makes its credit due. The
specification does not say whether a refused read is answered when its response is presented or
when it is taken, so the checker takes the first cycle in which the response is presented. In every
cycle, the credits that the requester holds plus the requests of that class whose credit is not
yet due must not exceed the configured count. Together with the quiescent check, which requires
every credit back, this gives exactly one credit per request and none ahead of its rule, whatever
the cycle timing of the counters.

The same slot record gives a check of its own. Every release must name a slot that a committed
write holds and whose data has not been taken, no write may commit with a slot that still holds
the data of another write, and every slot must be released at quiescent points and by the end of
the test. The summary prints the releases and how many of them came after the write's completion,
the cases in which this rule is stricter than one due at the completion alone. Releases are
taken before the commit of the same cycle, because ``awl_data`` never releases a slot in the cycle
of its commit, so a release in that cycle is reported.

Misses without allocation
-------------------------

The model judges every miss that commits without a way, in every test, against the reasons of the
interface specification (sections "Enforcement modes", "Victim choice" and "Stashes"), as the
reference model notes describe. Before, it did so only for partitions in mode off, so a read or
full-line write of a way-mask or quota partition that went to memory without a reason passed. The
summary of each test prints the misses checked by reason and by the requester's mode. In the runs
listed under Status, the four seeds of ``random_traffic`` checked 933 to 1,167 such misses, 307 to
508 of them of quota requesters at their maximum without an own line, the two seeds of
``random_traffic_full`` 7,615 and 8,036, ``part_mode_changes`` 354 and 419, and
``victim_tiers_traffic`` 741 and 791. An empty mask was reached only by ``victim_quota`` (one
write) before ``part_no_allocation`` was added, which sends a read, a full-line write and a
full-line stash into each reason, and into two entries that must allocate. It checked 38 misses
without allocation, 9 of them with an empty mask.

A quota partition at its maximum whose own lines in the set are all held by open trackers sleeps
until a tracker of the set closes. The model does not judge a miss without allocation in that
case, and ``quota_set_limit`` reaches it on purpose (see Quota at the set limit).

Injection polling
-----------------

The register map does not give the cycle in which an ``INJECT`` bit clears, and software polls it.
``corner_ecc_poison`` polls from the completion of the write that applies the injection and fails
when the bit is still set after ``2 x BANK_Q_DEPTH + 4`` cycles (20). The write's data goes with
its request, and once it has committed its bank write waits behind at most ``BANK_Q_DEPTH``
commands of two cycles each (interface specification, section "Data banks"). The four cycles
beyond that cover the buffer read ahead of the bank write, the cycle in which the bit clears and
one APB access. In a run on an earlier tree, the first read of ``INJECT`` after the write's
completion, 2 cycles later, showed the bit clear.

Resource use
------------

``random_traffic`` prints what the ports show of used-up resources, over the whole test. An AXI
read in flight holds a tracker and an AXI write in flight (AW to B) holds a write-back entry, so a
count at the configured number shows that every one was busy. Trackers that wait for a B before
their AR, and entries whose data is not yet in the line store, do not show, so the counts are
lower bounds. Ways held by trackers show only as AXI reads in flight to one set, and a tracker
stays open after its R until the fill is written, so the ports cannot show a full set. The return
reasons of the commit record show it instead. The port count of AXI reads in flight is a lower
bound of the busy trackers and not a check: a tracker that has taken its last R beat stays busy
until its fill is written. The figures below come from runs of ``random_traffic_full``, seeds 5
and 6, by ``dv/run_tests.sh``, the script of ``make test``, before the R input stage and the read
burst of the slow phase.

.. list-table::
   :header-rows: 1

   * - Resource
     - Seed 5
     - Seed 6
   * - most AXI reads in flight (64 trackers), cycles with all 64
     - 64, 200 cycles
     - 64, 186 cycles
   * - most AXI writes in flight (16 entries), cycles with all 16
     - 16, 7,361 cycles
     - 16, 6,803 cycles
   * - most AXI reads in flight to one set (16 ways)
     - 6
     - 5
   * - cycles with requests held for lack of a credit, RD, WB, ST
     - 141, 192,133, 1,515
     - 163, 192,209, 544
   * - returns with ``RET_SET_FULL``, ``RET_TRK_FULL``, ``RET_WB_FULL``
     - 155, 80, 5,209
     - 42, 122, 5,202

Sleeping requests
-----------------

The tests of the issue rules follow one request through the commit record by its class, source and
tag, and take the age of every request from the cycle it was accepted. A younger operation that
commits more than five cycles after the followed request's latest return was picked while that
request waited: P0 to P4 take four cycles, and we allow one pick made in the cycle of the return.

The wake bound is measured from the last R beat of the first fill of the line (P1) or of the set
(P2) after the request slept. It is 201 cycles: the issue bound of 163 eligible cycles, 6 cycles
for the wake, the pick and P0 to P4, and 32 cycles that we allow for the fill to close its tracker,
for which the specification gives no figure. No class IN operation runs in these tests.

Requirements and review findings
================================

.. list-table::
   :header-rows: 1

   * - Item
     - Covered by
   * - testbench with BFMs, AXI memory with latency and reordering, APB master
     - the models above
   * - read returns the latest write, write-backs exactly once, way masks, occupancy
     - the checker in every test, and the quiescent and memory checks at the end of each test
   * - stash to a line whose eviction is in flight
     - ``corner_stash_evict``
   * - way-mask shrink with dirty lines in removed ways being hit
     - ``corner_mask_shrink``
   * - a set whose 16 ways are all held by trackers
     - ``corner_set_all_held``
   * - core write-back racing a read miss
     - ``corner_wb_read_race``
   * - AXI read while a write to the line sits in the write-back buffer (DR-4)
     - ``corner_read_wb_buffer``
   * - DR-1, credits cycling against a busy bank
     - ``corner_credit_cycling``
   * - DR-2, same-set pairs
     - ``corner_same_set_pairs``
   * - DR-3, last write-back entry or tracker taken ahead of a dirty miss
     - ``corner_last_resource``
   * - DR-5, interleaved first beats of 16 IDs
     - ``corner_fill_interleave``
   * - DR-6, double-bit error then a merge
     - ``corner_ecc_poison``
   * - P1, a request starved by younger requests of its line
     - ``p1_line_sleeper``, ``cex_line_order``
   * - P2, a miss starved by younger misses of its set
     - ``p2_set_sleeper``, ``cex_set_order``
   * - DR-7, DR-8, DR-9
     - not visible at the ports; the tag pipeline unit test and the synthesis and layout runs
   * - reset under traffic and an access in the first cycle after reset
     - ``reset_mid_traffic``, ``reset_first_cycle``
   * - performance targets
     - ``perf_read_hits``, ``perf_stream_miss``, ``perf_stream_slices``, ``perf_isolation``

Partition, stash, ingress and maintenance audit
===============================================

We went through the partition, stash, ingress and maintenance requirements and the interface
specification item by item, and looked for a top-level test that checks each at the ports. Where
none did, the
test named in the second column was added for it. The write-data path and the write-back entries
were added to the audit when full-line writes began to be stored with every byte enable set and
the fill buffers' bank write flags were registered a cycle ahead.

.. list-table::
   :header-rows: 1

   * - Item
     - Checked by
   * - a table update applied at once, every operation seeing one whole entry
     - ``part_commit_atomic``, ``registers`` (staging applied only by the commit)
   * - enforcement mode, way mask, quota and allocation policy changed under traffic without
       draining
     - ``part_mode_changes``, ``random_traffic``
   * - stash mode changed under traffic
     - ``part_mode_changes``, ``random_traffic``, ``stash_mode_accept``
   * - no allocation outside the way mask, through every change
     - the checker (way mask and quota checks) in every test
   * - occupancy counters equal the valid lines per partition at every quiescent point
     - the checker's quiescent check, after each change in ``part_mode_changes`` and after each
       phase of ``random_traffic``
   * - a shrunken mask leaves lines in place, and no dirty data is lost
     - ``corner_mask_shrink``, memory checks of ``part_mode_changes`` and ``random_traffic``
   * - stash write to a line whose eviction is in flight
     - ``corner_stash_evict``
   * - way-mask shrink while dirty lines in the removed ways are hit
     - ``corner_mask_shrink``
   * - victim choice favors partitions over their maximum
     - ``victim_quota``, and under traffic the checker's tier check in every test and
       ``victim_tiers_traffic``
   * - a partition at or under its minimum is spared as a victim
     - ``victim_quota``, the checker's tier check, ``victim_tiers_traffic``
   * - quota mode: a partition at or over its maximum replaces only its own lines, and does not
       allocate without one; an empty mask does not allocate; the miss is still served
     - ``victim_quota``, ``part_no_allocation``, ``quota_set_limit``, the checker's tier check
       (own lines under traffic), ``victim_tiers_traffic``
   * - quota mode: a miss at the maximum whose own lines in the set are all held by trackers
       sleeps until a tracker closes
     - ``quota_set_limit``
   * - a read, full-line write or full-line stash miss goes without allocation only for an empty
       mask, a no-allocate partition (not a stash), a quota partition at its maximum with no own
       line in the set, or a stash at or over its maximum, and allocates otherwise, in every mode
     - the model's check of misses without allocation in every test (see Misses without
       allocation), ``part_no_allocation``
   * - enforcement mode 3 acts as quota mode, stash mode 3 as LLC plus hint
     - ``victim_quota``, ``stash_hit_hints``
   * - a stash hit, partial or full, sends a hint only in mode LLC plus hint and only when
       ``i_sreq_hint`` is set
     - ``stash_hit_hints``, ``stash_modes`` (full-line hits)
   * - credits per class, and a full RD class while write-backs flow
     - ``credits_classes``, ``credit_return``, ``reset_first_cycle``
   * - arbitration weights
     - ``arb_weights``
   * - class IN ahead of the urgent entries and the weighted round robin
     - ``in_priority``
   * - a read's credit only after its commit, a write's or stash's only after its completion has
       been taken and its data has left the ingress buffer, one per request, for every opcode back
       to back
     - the checker's credit rule in every test, ``trk_commit_load``, ``data_slot_enables``
   * - every tracker busy, merges up to four readers, fills of many trackers landing together,
       merges around a fill, misses past the pool held
     - ``trk_commit_load``, ``corner_set_all_held``, ``credits_classes``
   * - starvation bound of 128 + N - 1 eligible cycles
     - ``ingress_starvation``
   * - misrouted requests: ERR, log, count, interrupt, and the check off
     - ``credits_classes``
   * - stash at or over the maximum written through without allocating, in every enforcement
       mode
     - ``stash_modes`` (mode off), ``stash_quota_hints`` (way mask, quota)
   * - stash allocation ignores no-allocate
     - ``stash_modes``
   * - hint only after the stash's data is in the cache
     - ``stash_quota_hints`` (a read sent on the hint hits without an AR), the checker's hint check
   * - equal hints merged
     - ``stash_modes``
   * - a full 32-entry queue drops and counts
     - ``stash_modes``, ``stash_quota_hints``
   * - a hint dropped on a full queue even when the head leaves in that cycle, and a hint equal to
       the leaving head merged and not sent again
     - ``hint_queue_edge``
   * - hints sent in queue order, merged and dropped by the rules, drops counted in
       ``HINT_DROP_COUNT``
     - the checker's hint queue model in every test, ``hint_queue_edge``
   * - a stalled hint channel never stalls a request
     - ``stash_quota_hints``
   * - retry queue for set conflicts and a full tracker pool, without starvation
     - ``p1_line_sleeper``, ``p2_set_sleeper``, ``cex_single_reservation``, ``random_traffic``
   * - clean and invalidate by range and by partition under traffic
     - ``registers``, ``maint_bound``, ``random_traffic``
   * - range bounds inclusive, offset bits of the range registers ignored
     - ``maint_range_edges``
   * - range and command copied at the start, a second start refused with ``MAINT_CMD`` kept, a
       start clearing ``DONE``, ``IRQ_STATUS.MAINT_DONE``
     - ``maint_range_edges``
   * - a way held by an open tracker retried until the tracker closes, and then acted on
     - ``maint_held_way``
   * - a command written during the tag walk, a command cut by a reset
     - ``reset_first_cycle``, ``reset_mid_traffic``
   * - completion only after the write-backs of the walk have their B
     - ``review_maint_clean_done``
   * - completion bound
     - the checker's maintenance bound in every test, ``maint_bound``, ``maint_bound_urgent``,
       ``arb_weights``
   * - a full-line write or stash replaces its whole line whatever its byte enables, also in a
       slot whose last write was partial, on a hit, an allocation and a write-through
     - ``data_slot_enables``
   * - a partial write or stash after a full-line one in the same slot replaces only its enabled
       bytes, on a hit and a write-around
     - ``data_slot_enables``
   * - fills of one data bank from several fill buffers written in order, also behind the read of
       their victim while the bank queue pops back to back
     - ``data_fill_order``
   * - write-back entries freed in consecutive cycles and in one cycle, with reads waiting for
       their B and misses taking trackers, every entry usable afterwards
     - ``trk_commit_load``

Items with no top-level check, or with a partial one:

- a write's data leaving the ingress buffer, which the credit rule waits for, is taken from the
  slot release of ``awl_data``, which the testbench reads. The top-level ports do not show it;
- the cycle in which a hint joins the queue is taken from the release of its ST slot, a port of
  ``awl_data`` that the testbench reads. The top-level ports alone cannot place a hint in the
  cycle the head leaves;
- the eligibility of a class IN operation is not visible, so ``in_priority`` allows two picks of
  other classes after its acceptance. It shows class IN ahead of the weighted round robin, but
  not ahead of the urgent entries: with class IN placed below them in a copy of the RTL, the test
  still passed;
- victim choice within a tier (RRIP order) under traffic, because the model keeps no RRPV. The
  tier check accepts the occupancy of any of the last 8 cycles and skips the windows of table
  commits (see Victim tiers under traffic).

Cover points
============

Each of these is reached on purpose by the test named, and the test fails if the condition it
depends on is not seen (for example, fewer ARs than ways, a credit counter not at zero, or fewer
than 16 bursts in flight):

- every way of a set held by trackers (``corner_set_all_held``);
- every tracker busy and the RD class out of credits (``credits_classes``);
- every write-back entry busy (``review_part_full_wb_full``, ``corner_last_resource``);
- forward from the write-back buffer with its B outstanding, and a read waiting for a B
  (``corner_read_wb_buffer``, ``review_poll_wb_line``);
- first beats of 16 read IDs ahead of their second beats (``corner_fill_interleave``);
- hint queue full and equal hints merged (``stash_modes``);
- each stash mode with a hit, a full-line miss and a partial miss (``stash_modes``);
- RRESP error with merged readers and BRESP error (``axi_errors``);
- single-bit, double-bit and tag parity errors (``registers``, ``corner_ecc_poison``);
- maintenance of all four kinds under traffic, during the walk, and cut by a reset
  (``registers``, ``reset_first_cycle``, ``reset_mid_traffic``);
- misroute with the check on and off, reserved opcodes on both ports (``credits_classes``);
- a request returned with ``RET_LINE_BUSY`` in each of the RD, WB and ST classes while younger
  requests of its line arrive (``p1_line_sleeper``);
- a miss returned with ``RET_SET_FULL`` while younger misses of its set arrive
  (``p2_set_sleeper``);
- a stash asleep across a change of the stash mode (``stash_mode_accept``);
- RD credits returned while every response is held, and WB and ST credits held back by their
  completions (``credit_return``);
- all four arbitrated classes waiting at every pick, under four weight settings
  (``arb_weights``);
- reads waiting past the urgency threshold (``ingress_starvation``);
- at full size, every tracker and every write-back entry with its AXI burst in flight, and a miss
  returned because every way of its set was held (``random_traffic``);
- stashes at and over the maximum in way-mask and quota modes, and a full hint queue while the
  hint channel is held (``stash_quota_hints``);
- a victim taken against the RRIP order from each tier, a requester at its maximum restricted to
  its own lines, and no allocation at the maximum and with an empty mask (``victim_quota``);
- a quota requester at its maximum replacing its own lines over many misses, missing twice into a
  set without an own line, and waiting on its only own line held by a tracker
  (``quota_set_limit``);
- a maintenance operation on a way held by an open tracker (``maint_held_way``);
- at least 50 table commits under misses of the partition (``part_commit_atomic``);
- a new hint and a hint equal to the head arriving one cycle before, in and one cycle after the
  cycle the head leaves a full queue, and the checker's count of drops and merges in that cycle
  (``hint_queue_edge``);
- class IN operations arriving while the other classes are picked in most cycles
  (``in_priority``);
- victims checked in every tier, for requesters of every mode and for quota requesters at their
  maximum, under traffic (``victim_tiers_traffic``);
- every tracker with its AR in flight, misses returned with ``RET_TRK_FULL``, and a read merged
  or returned within 8 cycles after its fill's last R beat (``trk_commit_load``);
- write-back entries freed in consecutive cycles and two in one cycle, with a tracker allocated
  within 2 cycles of a free (``trk_commit_load``);
- a class IN operation arriving while three or more reads are urgent (``in_priority``);
- every WB and ST slot taken at once by partial writes, then by full-line writes, then by partial
  writes again, and full-line writes of each class hitting, allocating and going through
  (``data_slot_enables``);
- fills of one data bank closing back to back, and a fill waiting behind the read of its victim
  (``data_fill_order``);
- a read, a full-line write and a full-line stash missing with an empty mask, with no-allocate in
  three modes and at a maximum of 0 in quota and way-mask mode (``part_no_allocation``).

Line and branch coverage
========================

Line and branch coverage is collected in every run of ``make test``. The top-level and unit
testbenches are built with Verilator's ``--coverage-line``, which records line points (the
statements of a procedural block, with their source lines) and branch points (each arm of an
``if``, ``case`` or ``?:``). Every run writes its own data file, and ``make coverage`` merges the
files of the last test run with ``verilator_coverage`` and reports lines and branches for each file
under ``rtl/``, for each unit and in total (``dv/coverage.sh``). A point counts as hit when any run
of any configuration hit it. The target fails below 90% of lines or of branches, and on a waiver
that no longer matches a point. Note that a continuous assignment has no line point, so only the
arms of its ``?:`` are counted, and files without procedural code outside their assertions
(``awl_top``, ``awl_mshr``, ``awl_mshr_pick``, the ECC wrappers) do not appear.

Exclusions are listed in ``dv/coverage_waivers.txt``, one per line with its reason. An entry names
a file and line range, or a section of the file (``ASSERTIONS``, from the section comment to
``endmodule``). The file excludes:

- the assertion sections of ``rtl/`` and ``rtl/prim/``, which hold only the fail actions of
  concurrent assertions,
- the starvation counter of ``awl_ingress_entry`` and its assertion, simulation-only code under
  ``ifndef SYNTHESIS``,
- two function arms that only return (``awl_ingress_pick``, ``awl_tagpipe_keys``), which
  Verilator 5.052 never counts although they are taken,
- the saturation of the 32-bit error counters of ``awl_cfg``, which needs 2^32 events,
- the default arm of a case in ``awl_cfg_maint`` that lists all four values of its 2-bit state
  type.

The register unit testbench writes its coverage data as well.

One measurement on the shared machine gave 44.6 minutes and 3,330 CPU seconds for ``make test``
with coverage against 25.1 minutes and 1,830 CPU seconds without, so coverage makes ``make test``
about 80% slower, mostly in the C++ compile of the two top-level builds.

The table below comes from an early CI run on a clean clone, the run with 168 passed that Status
names, made before the tests of the audit, the full-size random traffic and the maintenance
bound check were added. It is kept for its split by unit and does not describe the present tree.
The later figures are totals only. The CI run of 207.6 CPU minutes (see Run time) gave 98.9% of
lines (2,174 of 2,198) and 98.9% of branches (706 of 714). The last recorded figure, which the
README gives, is 98.9% of lines (2,186 of 2,211) and 98.9% of branches (718 of 726), from
``make coverage`` after ``make test``. This note does not record which run gave it, its split by
unit or its points not hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Lines hit
     - Branches
     - Branches hit
   * - ``axi``
     - 86
     - 86 (100.0%)
     - 32
     - 32 (100.0%)
   * - ``cfg``
     - 398
     - 398 (100.0%)
     - 106
     - 106 (100.0%)
   * - ``data``
     - 370
     - 370 (100.0%)
     - 120
     - 120 (100.0%)
   * - ``ingress``
     - 408
     - 406 (99.5%)
     - 134
     - 134 (100.0%)
   * - ``mshr``
     - 267
     - 267 (100.0%)
     - 92
     - 92 (100.0%)
   * - ``part``
     - 21
     - 21 (100.0%)
     - 10
     - 10 (100.0%)
   * - ``pkg``
     - 14
     - 14 (100.0%)
     - 2
     - 2 (100.0%)
   * - ``prim``
     - 60
     - 60 (100.0%)
     - 24
     - 24 (100.0%)
   * - ``stash``
     - 37
     - 37 (100.0%)
     - 18
     - 18 (100.0%)
   * - ``tagpipe``
     - 370
     - 369 (99.7%)
     - 134
     - 134 (100.0%)
   * - **total**
     - 2031
     - 2028 (99.9%)
     - 672
     - 672 (100.0%)

In the run of the table, three lines were not hit:

- the urgent grant of ``awl_ingress_pick``, because no test of that tree had an entry wait past
  the urgency threshold (128 cycles). ``ingress_starvation``, added after that run and passed in
  the later CI runs, fails unless some read waits past the threshold, and its issue bound holds
  only with the urgent grant taken, so the grant is reached now. Whether the later coverage runs
  counted it as hit is not recorded here,
- a return of ``awl_tagpipe_decide`` for a data bank queue that is short (``RET_BANK_FULL``),
  which ingress prevents by checking the bank queue room before issue.

Status
======

These are the runs that this note records, oldest first:

- An early CI run on a clean clone, before the tests of the audit, the full-size random traffic
  and the maintenance bound check were added, had 168 passed and ``cex_single_reservation``
  failed, then a listed known issue. The coverage table comes from this run.
- The CI run of 207.6 CPU minutes and the one of 228.7 CPU minutes on the idle machine (see Run
  time) passed.
- ``make test`` with ``JOBS=2``, after the top-level builds moved to ``-O1`` without DFG, had 199
  passed and none failed.
- A CI run (see Run time) passed lint and elaboration, and stopped after ``make test``
  with 204 passed and 1 failed (``victim_tiers_traffic`` seed 1 small). The later steps, run by
  hand in the same clone, failed only on the mutant ``M27``, which has since been waived.
  ``make formal`` and ``make coverage`` passed.
- ``make mutants`` with the options of CI, without coverage, reused 5 rows and gave every other
  row the status of the table (see Run time). The mutation note records the later run of the
  moved rows ``M25``, ``M30`` and ``M32``.

- The CI run of 48 minutes and 227 CPU minutes (see Run time) passed, with 214 passed and none
  failed, on the RTL with the changes to the write-data buffers and credit count of
  ``awl_ingress``, the tracker commit fields of ``awl_mshr`` and the fill flags of
  ``awl_data_fill``, and with the checks added with them (the full credit rule of the checker,
  every miss without allocation judged by the model in every mode, ``quota_set_limit``,
  ``part_no_allocation``, the fifth phase of ``victim_tiers_traffic`` and the last part of
  ``in_priority``).
- The last CI run (clean clone, empty HOME, ``JOBS=8``), on the RTL and tests before the port
  outputs were gated with the reset and the reset checks covered the first cycle of reset,
  passed: 230 passed and ``axi_bready_after_reset`` failed as a listed known issue, every mutant
  row kept the status of the table, the proofs passed, and coverage was 98.9% of lines (2,196 of
  2,221) and of branches (724 of 732). It was the first CI run of the ``one_credit``
  configuration, ``one_credit_slots``, ``part_mask_high_ways``, the credit tests sized from the
  configured credits, the fill close time check of the data unit testbench and the assertions
  added to the AXI, maintenance, stash, data, tracker and primitive units.
- The last CI run (clean clone, empty HOME, ``JOBS=8`` on an otherwise idle 8-core machine), on
  the RTL with the R input stage and the reset gates and the tests and checks added with them,
  passed in 15 minutes and 69.8 CPU minutes: 237 passed and none failed, every mutant row kept the
  status of the table, the proofs passed, and coverage was 98.9% of lines (2,236 of 2,261) and of
  branches (734 of 742). It was the first CI run of ``axi_comb_paths``, ``corner_r_stage``,
  ``reset_partial``, the stalled-memory phase of ``reset_mid_traffic``, the read burst and pool
  check of ``random_traffic`` and the reset checks of every cycle with ``i_rst_n`` low.

- The last CI run (clean clone, empty HOME, ``JOBS=3`` on the 8-core machine beside the
  ``awl_mshr`` layout), on the RTL with read IDs in rotation and the fill buffer kept per tracker,
  passed in 49 minutes and about 140 CPU minutes: 240 passed and none failed, the mutants ran with
  ``M23`` and ``M24`` at their new lines (3 equivalent, 25 killed, 2 waived), the proofs passed,
  and coverage was 98.9% of lines and of branches. It was the first CI run of
  ``perf_stream_slices``, ``axi_id_rotation`` and the read ID check of the reference model.

- With the hint queue model of several delays (see Hints at any queue delay), ``hint_staged`` and
  ``ingress_back_to_back`` passed at small and full size without coverage, and so did the small
  runs of ``smoke_paths``, ``reset_mid_traffic``, ``random_traffic``, ``corner_stash_evict``,
  ``stash_modes``, ``stash_mode_accept``, ``part_mode_changes``, ``stash_quota_hints``,
  ``stash_hit_hints``, ``hint_queue_edge`` and ``reset_partial``. The other runs of ``make test``
  have not been made with that model. In a copy of the testbench that changed the hint outputs
  of the slice, a hint sent a second time and a hint lost at the port, each planted once in the
  held, open and 60% stalled phases of ``hint_staged``, failed the test in all six runs.

- The last CI run (clean clone, empty HOME, ``JOBS=3`` on the 8-core machine beside two layouts),
  on the RTL with the hint stage of ``awl_stash``, the one-hot selects of ``awl_tagpipe`` and the
  shorter accept and issue paths of ``awl_ingress``, passed in 44 minutes and 122.5 CPU minutes:
  244 passed and none failed, the mutants ran with ``M32`` and ``M33`` at their new lines
  (3 equivalent, 25 killed, 2 waived), and the proofs passed. Its coverage step gave 98.8% of
  lines and 98.7% of branches, with two waivers of ``awl_ingress_entry.sv`` and
  ``awl_ingress_pick.sv`` still on the lines their code had left. With the waivers moved to the
  new lines, ``make coverage`` on the data of the same run gave 98.9% of lines (2,297 of 2,322)
  and 99.0% of branches (776 of 784). It was the first CI run of ``hint_staged``,
  ``ingress_back_to_back`` and the model's hint queue at several delays.

``dv/tests/known_issues.txt`` lists no run.

In a copy of ``quota_set_limit`` that put A in way-mask mode instead of quota mode, each of its
three cases failed on its own checks: lines of B written back, A's repeated reads served from the
cache, and the second miss sending its AR while the way was held.

In ``in_priority`` 11 of the 32 failed fills of the last part arrived while three or more reads
were urgent, and none waited for a pick of another class. The slot releases that came after the
write's completion, which the older rule did not wait for, numbered 503 of 612 in
``data_fill_order``, 1,498 of 1,516 in ``corner_credit_cycling`` and 16,822 and 17,160 in the two
seeds of ``random_traffic_full``. The new credit and allocation checks were not tried against a
planted fault.
