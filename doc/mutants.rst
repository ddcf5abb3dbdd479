===============
Mutation checks
===============

We check that the tests notice real faults by planting 30 one-line faults in the RTL and running
each against the test that should catch it. These are deliberate test faults. Each one is applied
to its own copy of the tree under ``build/mutants/<id>/``, never to the working tree, and no fault
is ever part of the shipped RTL.

The faults are kept in one table, ``dv/mutants.tsv``, which ``scripts/mutants.py`` writes and
reads. The table is committed before any of its rows is run. The old and new texts are whole
lines without their indentation, and the script keeps the indentation when it applies a row. The
option ``--table <file>``, given before the command, points the script at another table.

Commands
========

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - ``python3 scripts/mutants.py count``
     - prints the lines of logic of each unit and the shares they give
   * - ``python3 scripts/mutants.py draw --unit <unit> [--seed <n>] [--test <script>]``
     - adds rows until the unit holds its share, and writes only the table
   * - ``python3 scripts/mutants.py run [--unit <unit>] [--timeout <s>] [--jobs <n>]``
     - runs every live row (``make mutants``), updates the status column and prints a summary

Shares
======

The 30 faults are shared among the eight units by their lines of logic, with at least one per
unit, by largest remainder. A line of logic is a non-blank, non-comment line of
``rtl/<unit>*.sv`` (packages excluded) that is not a declaration, a module port or parameter
list, an instance header, a bare ``begin``/``end`` keyword line or part of the assertion block.
Half of all 30 faults go into control lines and half into datapath lines. A unit with an odd
share gives its extra row to control and datapath in turn, starting with control, in the order of the table below.

The shares were fixed at the first draw from the counts below and are held in the script, so
that a unit drawn later takes exactly its share.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines of logic
     - Control rows
     - Datapath rows
   * - ``awl_ingress``
     - 630
     - 3
     - 3
   * - ``awl_tagpipe``
     - 632
     - 3
     - 3
   * - ``awl_mshr``
     - 385
     - 2
     - 2
   * - ``awl_data``
     - 639
     - 3
     - 3
   * - ``awl_part``
     - 34
     - 1
     - 0
   * - ``awl_stash``
     - 45
     - 0
     - 1
   * - ``awl_axi``
     - 170
     - 1
     - 1
   * - ``awl_cfg``
     - 441
     - 2
     - 2

A unit's rows are drawn when its own tests first pass. ``awl_tagpipe``, ``awl_mshr``, ``awl_data``
and ``awl_cfg`` have unit testbenches, and their rows were drawn with the whole testbench as their
test. ``awl_ingress``, ``awl_part``, ``awl_stash`` and ``awl_axi`` have no testbench of their own,
so their own tests are top-level tests, and their rows were drawn with a short list of them, all of
the small configuration, so that a row needs one top-level build.

We then ran every killed row against each test of its list, or each configuration of its
testbench, and gave it the cheapest one that killed it. Most rows are killed by the smallest
configuration of their testbench. ``M04`` survives the ``formal_size`` and ``small``
configurations of the tag pipeline testbench, which have 4 ways, and is killed by ``wide``, which
has 16. A top-level row is killed within seconds, so its cost is the small top-level build, and
it names one test. ``M28`` names the four seeds of ``random_traffic``, because after the change to
one reservation per waiting request ``reset_mid_traffic`` no longer kills it, while seeds 1 and 2 of
``random_traffic`` stop it on the assertions of the line and set sleeper issue rules. The equivalent rows
keep the tests they were drawn with.

A line is control if it starts an ``if``, ``case`` or ``for``, steps a counter, or assigns or
connects a signal whose name, read from its end, names a control word (valid, ready, state,
count, credit, grant, request, full, empty, pointer, done, error and the like) before a data word
(data, address, row, line, tag, mask, index and the like). Write strobes (``wr_*``, ``rd_*``) are
control. Every other line is datapath, and a continued statement keeps the kind of its first line.

Drawing
=======

Every pick is made by ``shuf -n 1`` with a ``--random-source`` file of SHA-256 blocks computed
from the seed in the row and the row's own label, so a draw repeats exactly from the same tree.
For each row we pick, in order:

#. a line among the unit's lines of logic of the row's kind that carry at least one operator and
   hold no live row,
#. an operator among those that apply to that line,
#. one place on the line, if the operator applies at several.

The operators are:

* ``==`` to ``!=``, and ``!=`` to ``==``
* ``&&`` to ``||``, and ``||`` to ``&&``
* ``<`` to ``<=``, and ``>`` to ``>=`` (relational only)
* ``+`` to ``-``
* ``1'b1`` to ``1'b0``, and ``1'b0`` to ``1'b1``
* drop a negation (``!x`` to ``x``)
* invert the condition of an ``if``
* swap the two arms of a one-line ``?:``
* drop the lowest set bit of a sized constant wider than one bit
* off-by-one on an index (``[i]`` to ``[i + 1]``)

A later draw only adds rows. A row leaves the count only with status ``no build`` or
``line gone``, and the next draw for its unit then adds a replacement of the same kind.

Moved and gone lines
====================

When the RTL changes, we check the old text of every row against its file and line. A row whose
statement is unchanged but now sits on another line, or in a file split off from its own, is
pointed at the new place. Its old and new texts stay as they were, and its note gives the place it
moved from. A row whose statement no longer exists as written gets the status ``line gone`` and a
note that names what replaced it.

The split of ``awl_ingress`` into sub-modules, the split of ``awl_tagpipe_decide``, the change to
one reservation per waiter and the move of the data buffers into two-port RAM left eleven rows on
other lines (``M01``, ``M02``, ``M05``, ``M06``, ``M12``, ``M13``, ``M15``, ``M16``, ``M25``,
``M27`` and ``M30``). The loop of ``M27`` was part of the function ``index_of``, which
``awl_ingress_accept`` and ``awl_ingress_answer`` then each held, and the row pointed at the copy
in ``awl_ingress_accept``, because that copy served most of the uses of the original. The
function has since moved into a class of ``rtl/awl_ingress_pkg.sv``, whose one copy both modules
call, and the row now points there (see the waiver of ``M27`` under Running). Three rows lost
their lines:

* ``M11`` (``awl_data``, control), because the bank now takes fill writes through its RAM port
  arbiter and ``o_fill_ok`` is computed from its grant,
* ``M26`` (``awl_ingress``, control), because the answer registers moved into
  ``awl_ingress_answer``, where the acknowledge is the output ``o_ans_ack``,
* ``M29`` (``awl_ingress``, datapath), because the single reservation per pool, given to the
  oldest waiter, was replaced by one reservation per waiter in ``awl_ingress_resv``.

Their replacements are ``M31`` to ``M33``, drawn with seed 1. ``M31`` was drawn with the whole
``awl_data`` testbench. ``M32`` and ``M33`` were drawn with the list of top-level tests of the
first ``awl_ingress`` draw less ``arb_weights``, which was a listed known issue at the time of
the draw, so its baseline run would have failed. That list holds the full-size seed of
``reset_mid_traffic``, so both top-level configurations were built for these two rows.

We then ran the eleven re-pointed and three new rows with ``JOBS=3``, after passing baselines of
their tests. The results are:

* ``M01``, ``M02``, ``M06``, ``M12``, ``M13``, ``M15``, ``M16``, ``M25``, ``M27`` and ``M30``
  were killed by the tests they name,
* ``M31`` was killed by the ``full``, ``small`` and ``small_macro`` configurations of the
  ``awl_data`` testbench, each of which stopped before printing its summary, and now names
  ``small``,
* ``M32`` was killed by ``reset_mid_traffic``, ``random_traffic`` and ``p1_line_sleeper``, and
  now names ``p1_line_sleeper``,
* ``M05`` passed its test and was proved equivalent again on the changed ``awl_tagpipe.sv``,
* ``M33`` passed all six tests of its list. Its line drives ``core_same`` for the maintenance
  entries, and ``core_same`` is read only under ``core_class``, which holds only read and
  write-back entries, so the mutant cannot change an output. The script's eqy set-up, run on it
  alone, proved 1,232 of its 1,236 partitions and failed on the four that are bits 32 to 35 of
  ``core_same`` itself, because eqy matches that net by name and cuts the design there. The row
  is ``survived`` and waived for that reason, one of the two waivers allowed. No proof with
  ``core_same`` left unmatched (``EQY_SETUP``) has been run.

The other 16 live rows were not run again. Their files were unchanged or their lines held the
same text, and they keep the results of their last run. The merge of the reservation rank then
moved the line of ``M25`` by one (184 to 185), and it also changed ``awl_tagpipe.sv``. ``M05``
was proved again on the later sources (see Run cost).

The move of the tracker reader lists into a payload RAM moved ``M07`` and ``M10`` in
``awl_mshr_trk.sv`` (lines 211 and 268 to 227 and 284) and took the line of ``M09`` (``awl_mshr``,
datapath), because the invalidate now takes its line from the line read that it shares with AR
and the read error report (``line_rd``). Its replacement ``M34`` was drawn with seed 1 and the
whole ``awl_mshr`` testbench. It fell on the advance of the member pointers in
``awl_mshr_pick.sv``, which changes only the pick order, so the tracker testbench, which checks
that every pick is legal but not which one is made, passed it in all four of its configurations.
The pick testbench (``pick`` and ``pick_odd``) was added for the pick order and its wait bound,
which the tracker unit note states, and it killed the row. ``M34`` now names ``pick``.

We ran ``python3 scripts/mutants.py run --rows M07 M09 M10 M34 --jobs 1``, after passing baselines
of their tests. ``M07`` and ``M10`` were killed by ``unit/mshr/formal``, ``M34`` by ``pick`` and
``pick_odd``, and ``M09`` was skipped as gone. Run again with ``--rows M34``, ``M34`` was killed
by ``pick`` alone. Later changes of ``awl_mshr_trk.sv`` moved ``M07`` and ``M10`` again, to lines
257 and 317, with their text unchanged.

The cut of the row storage of ``awl_tagpipe`` moved the lines of ``M01``, ``M02``, ``M03``,
``M05`` and ``M06``, and no row lost its line. ``M03`` now sits in the RAM address select of
``awl_tagpipe_wbuf``, because the walk takes its write data from the parent. We ran ``M01`` to
``M04`` and ``M06`` with ``--jobs 1`` after passing baselines of ``unit/tagpipe/formal_size`` and
``unit/tagpipe/wide``, and each was killed by the test it names. ``M05`` was run with
``--skip-baseline``. Its copy passed all 78 tests of the four configurations of
``unit/tagpipe``, and eqy proved it equivalent again on the changed ``awl_tagpipe.sv``.

The search assertions added to ``awl_tagpipe.sv`` moved no row of the tag pipeline. After ``dv/unit/tagpipe/run.sh`` had passed on the merged RTL, we ran ``python3
scripts/mutants.py run --rows M01 M02 M03 M04 M05 M06 --jobs 1 --skip-baseline``. ``M01`` to
``M04`` were killed by the tests they name. The copy of ``M05`` passed all 78 tests of
``unit/tagpipe``, and its equivalence proof on the changed ``awl_tagpipe.sv`` was stopped after
13 minutes on a loaded machine, with 484 of its 2,584 partitions proved and none failed, to leave
the cores to the formal proofs. The run was stopped with it, before ``M06``, which was then run
alone with ``--rows M06`` and killed by ``unit/tagpipe/formal_size``. ``M05`` was proved
equivalent again later, in the run of Run cost that recorded the digests of the table, and the
digest in its note matches the present sources, so ``make mutants`` with ``--reuse-proofs`` keeps
its status without a proof.

Counting a freed ingress entry from the free vector, and the removal of the free count port of
the ingress entries, moved ``M25`` to line 184 of ``awl_ingress.sv``, ``M30`` to line 63 of
``awl_ingress_credit.sv`` and ``M32`` to line 150 of ``awl_ingress_entry.sv``. We ran
``python3 scripts/mutants.py run --rows M25 M30 M32 --skip-baseline --jobs 2``, and all three
were killed again, ``M25`` and ``M30`` by ``credits_classes`` (seed 1, small) and ``M32`` by
``p1_line_sleeper`` (seed 1, small). The run took 16.1 CPU minutes and 8.8 minutes. It ran no
baseline. Both tests passed on this RTL in the last ``.ci/run`` (top-level test plan, section
"Run time").

The timing changes of this release moved seven rows, with their text unchanged. The hint stage of
``awl_stash`` moved ``M22`` to line 175. The one-hot selects of ``awl_tagpipe`` moved ``M01``
(line 554 of ``awl_tagpipe_decide.sv``), ``M02`` (138 of ``awl_tagpipe_fwd.sv``), ``M04`` (57 of
``awl_tagpipe_pick.sv``), ``M05`` (564 of ``awl_tagpipe.sv``) and ``M06`` (437 of
``awl_tagpipe_decide.sv``). The shorter ingress paths moved ``M32`` to line 151 of
``awl_ingress_entry.sv`` and ``M33`` to line 210 of ``awl_ingress_accept.sv``, which is again the
``core_same`` assignment of the maintenance entries. ``python3 scripts/mutants.py run --rows M22``
killed ``M22`` with ``stash_modes``. ``--rows M01 M02 M04 M05 M06`` killed ``M01``, ``M02``,
``M04`` and ``M06`` with the tests they name and proved ``M05`` equivalent again on the changed
sources. In the ``make mutants`` of the last ``.ci/run``, ``M32`` was killed again by
``p1_line_sleeper`` (seed 1, small) and ``M33`` survived its tests again, as its waiver expects.

Running
=======

``run`` first runs each named test once on an unchanged copy, and stops with an error if one
fails. With ``--skip-baseline`` it leaves these runs out. CI does so, because the make that runs
the mutants fails unless ``make test`` passes every test a row names. The script refuses the
option when a row names a test listed as a known issue. Then, for each live row, it copies the
tree, checks that the old text is still on its line, replaces the line, and runs the row's test
there. ``--rows`` followed by row ids runs only those rows.

Every test of a row is run through ``dv/run_tests.sh`` in the copy, so a row can name a single
top-level test, a whole unit testbench (``unit/tagpipe``) or one of its configurations
(``unit/tagpipe/small``). A row names the cheapest test that we have seen kill it, and rows whose
simulation survives keep the test they were drawn with. The unit rows start first. The rows with
a top-level build start after them, and each waits until no top-level build of a ``make test`` in
the same tree is running (``build/tb/<config>.lock``).

The rows share one make jobserver. It has ``--jobs`` tokens, or ``JOBS`` where that is set, or
else one per processor, and under a make without either it is the jobserver of that make
(``make -j8 mutants``). A row holds one token while it runs, and its builds and simulations take
more as they come free, so that the last rows build with every core.

A row builds as ``make test`` does, with coverage and the same Verilator options. The script
names the build folder of ``make test`` in ``TB_REFERENCE``, and ``dv/run_tests.sh`` compares
every file that Verilator wrote for the row with the copy in that folder. A fault changes only a
few of them. The row copies the objects of the others from that build, with its precompiled
headers and the Verilator runtime, and compiles the changed files at ``-O0`` without the
precompiled header, because a row's test is short. That is why a top-level row waits for the
builds of ``make test``, and why ``make test`` runs before ``make mutants``, as in CI. A fault
that changes a header of the model changes every file that includes it, so such a row compiles
every file at ``-O0`` through the compiler cache, as it does when the build of ``make test`` did
not finish or used another compiler or ``TB_CXX_OPT``. The build log of the row
(``build/mutants/<id>/build/tb/<config>/build.log``) says how many files differed and how many
objects it took.

In the CI runs before this change, ``M21``, ``M27`` and ``M32`` compiled the small configuration
in full (1,496, 1,476 and 1,493 CPU seconds) although the cache held the builds of ``make test``.
Verilator's DFG pass names the temporaries it makes with one counter across the whole model
(``__VdfgRegularize_h<hash>_0_<n>``). The fault of ``M21`` changes how many it makes, which
renumbers the rest, so 26 of the 67 C++ files of the small configuration and the model header
changed. The top-level builds now run with DFG off (``-fno-dfg``), and then ``M21`` and ``M32``
each change two C++ files and no header. ``M27`` runs
a loop one step past the end of a vector, and the read past the end adds a variable of random
value to the model (``--x-assign unique``), so its header still changes and it compiles every
file at ``-O0``.

A row's result is read from the verdict lines of ``dv/run_tests.sh``. A ``FAIL`` line that
reports no build, or a failing unit configuration whose build left no executable model, makes the
row ``no build``, and one that reports the script's own time-out makes it ``timed out``. Any other ``FAIL`` line, or a ``KNOWN``
line, is a kill, because the baseline run of the same tests passed. A test stopped by the
testbench watchdog has failed, and that is a kill. The line printed for a killed top-level row
names the tests that failed, with their run times. A job of ``dv/run_tests.sh`` that leaves no
result, because it or its build was stopped, is reported as ``(no result``, which makes the row
``error``.

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
   * - ``killed``
     - the test failed (a mismatch, an assertion or the testbench cycle limit)
   * - ``survived``
     - the test passed
   * - ``equivalent``
     - the test passed and eqy proved the mutated module equivalent to the original
   * - ``no build``
     - a Verilator build of the test produced no executable model
   * - ``line gone``
     - the old text is no longer on that line
   * - ``timed out``
     - the wall-clock limit per row (``--timeout``, default 3600 s) was reached
   * - ``error``
     - the test script is missing or stopped before any build
   * - ``not run``
     - drawn and never run

``M27`` was waived when ``lowest`` and ``index_of`` moved from the two ingress modules into one
class of ``awl_ingress_pkg``. Its fault adds a pass to the loop of ``index_of`` that reads bit
``ENTRIES``, one past the end of the vector. The language reads that bit as X, and an ``if`` on
X takes its else branch, which is empty, so the function's result does not change in simulation.
Verilator reads the bit as 0 in a class function (a 40-entry check of every one-hot input gave
the same index with and without the fault), while in the module copy it had before,
``--x-assign unique`` gave the read a random value, which ``credits_classes`` caught. The script's
eqy set-up compares a module, not a package. It is the second waiver, with ``M33``.

A build error is never a kill, and neither is a time-out. ``run`` exits non-zero if any row is
``timed out``, ``error``, or ``survived`` without a waiver, and also if a live row turns
``line gone`` or ``no build`` in the run, because the table then holds fewer than 30 live rows
until that row is re-pointed or replaced. A survivor gets a new test, or is
proved equivalent with eqy. At most two rows may be waived, each with a note that starts with
``waived:`` and gives the reason.

Equivalent mutants
==================

A row whose note starts with ``equivalent:`` is proved after its test passes. The script writes
an eqy set-up in the copy that compares the module of the mutated file, as the original and as
the mutant, with every module below it kept as a black box. Both sides are the same code below
that module, and eqy checks the inputs of every black box, so only the mutated module is
compared. Memories are mapped to flops first, because eqy cannot match the outputs of an
unmapped memory. The module runs at its default size unless its row asks for the formal size (4
sets, 4 ways, 4 trackers, 4 write-back entries). ``M05`` is proved at the formal size, where its
proof takes about 8 minutes on two cores. The sby strategy runs smtbmc with yices at depth 5.

eqy matches registers by name and cuts the design there, so a mutant that changes only a reset
value is reported as different even when nothing reads it. For such a row the script leaves the
register, and the registers that gate its reads, unmatched (``EQY_SETUP`` in the script). An
unmatched register of the original starts at X, and eqy compares only defined values, so the proof
then holds from reset. As a check of that set-up, we ran the set-up of ``M05`` (before memories
were mapped) on a copy in which the reset value of ``p4_valid_r`` was flipped instead, and eqy
reported the two as not equivalent.

The status ``equivalent`` is given only by a passing proof. A proof that fails leaves the row
``survived``, and one that cannot run leaves it ``error``.

Reused results
==============

CI keeps the recorded status of two kinds of row without a build, a test or a proof:

- with ``--reuse-proofs``, an ``equivalent`` row whose note carries the digest of the sources of
  its last passing proof (``[proved on sources ...]``),
- with ``--reuse-waivers``, a waived row that is ``survived`` and whose note carries the digest of
  the sources on which it last survived (``[survived on sources ...]``),

as long as the same digest comes out of the tree at the start of the run. The digest is SHA-1,
cut to 16 hex digits, over the row's line, old and new text and eqy set-up, and over the contents
of its original file, every package of ``rtl/awl.f`` and the file of every module that the
original file instantiates. The proof reads no other file that can change its result, because
it elaborates only the mutated module, with the modules below it as black boxes. The digest is
taken from file contents only, never from dates. A change to any of these files, or a note with
no digest, runs the row again with its test and, for an equivalent row, its proof, and the run
records the new digest. A run without the two options builds and runs every live row.

A reused row is printed with its kept status, the word ``reused``, the digest and the reason from
its note, for example::

   M27 survived rtl/awl_ingress_pkg.sv:32 < to <= (reused, sources 0123456789abcdef unchanged
   since it survived; waived: the extra pass reads bit ENTRIES, ...)

and the summary line of ``run`` gives the number of reused rows.

We reuse only these two kinds, because while the digest matches no run of them can fail
``make mutants`` by a result. Such a row can be killed, which passes and only makes its proof or
waiver unneeded, or it can survive, which is waived or proved again on the same sources. What
reuse gives up is a run that cannot build or finish. The tests, the testbench and the modules
that the file does not instantiate are outside the digest, so a change there that stops the
mutant from building or running is found only by a run without the options. The proof of
``M05`` holds at the formal size, so its reuse also skips the tag pipeline tests at the other
sizes, which could only kill it. Killed rows are never reused, because a kill depends on the tests
and on the whole design.

Run cost
========

The script prints the wall time of each row from the moment it gets its token and its CPU time,
which is that of every process the row waited for, including an equivalence proof. For each
top-level configuration that a row built it adds the number of generated files compiled at
``-O0`` and the number of compiles that missed the compiler cache, which ``dv/run_tests.sh``
writes to the row's build log. The two counts are equal when every unchanged file came from the
cache.

In the last full ``make mutants`` before the reuse options (``JOBS=4``, on the clone of a
``.ci/run``), the largest rows were ``M23`` (1,239 CPU seconds), ``M33`` (1,128), ``M21``
(830), ``M22`` (790) and ``M05`` (308), and the step took 98.9 CPU minutes. ``M05``, ``M08``,
``M23`` and the two waived rows are now reused while their sources are unchanged.

We then measured the rows on the shared 8-core machine at a load average of 13 to 24, with
``COVERAGE=0`` and ``--skip-baseline``, after ``COVERAGE=0 JOBS=2 bash dv/run_tests.sh
victim_tiers_traffic trk_commit_load`` had built both top-level configurations in the same tree.
The coverage builds of ``make test`` and CI were not used.

- ``COVERAGE=0 python3 scripts/mutants.py run --rows M05 M08 M23 M27 M33 M21 M22 --skip-baseline
  --jobs 2`` took 60.7 CPU minutes and 36.2 minutes. ``M05`` (1,209 CPU seconds), ``M08``
  (764) and ``M23`` (1,379) passed their tests and were proved equivalent again, and ``M27``
  (43) and ``M33`` (101) survived. This run recorded the digests that the table now holds.
  ``M21`` (60 CPU seconds) and ``M22`` (83) each compiled 4 of the 74 files of the small
  configuration at ``-O0``, so their 830 and 790 seconds of the earlier run were not reproduced,
  and their cause is still not known.
- ``COVERAGE=0 python3 scripts/mutants.py run --skip-baseline --reuse-proofs --reuse-waivers
  --jobs 2``, with the options of CI, reused 5 rows and ran 25. Every status matched the table.
  It took 16.8 CPU minutes and 9.0 minutes. The largest rows were ``M24`` (85 CPU seconds),
  ``M16`` (82), ``M28`` (75), ``M13`` (68), ``M12`` (66), ``M25`` (65) and ``M02`` (64). Each
  top-level row compiled 2 to 8 files at ``-O0`` and missed the cache on exactly those, except
  ``M21`` and ``M22``, whose ``-O0`` files the run before had left in the cache.

In the ``.ci/run`` before the shared objects below (``JOBS=8``), the step reused 4 rows and took
19.6 minutes and 131.9 CPU minutes. Its eight top-level rows started together and took 760 to 800 CPU seconds each, because
56 to 84 of their 95 compiles missed the cache that ``make test`` had filled, for a reason not
found. Run again after a ``make test`` of the same RTL, all seven top-level rows together missed
only the files their faults change. A top-level row now copies the objects of the unchanged files
from the build of ``make test`` instead of looking them up in the cache. The seven rows then took
4.8 CPU minutes together, each killed by the test of its row (``python3 scripts/mutants.py run
--rows M21 M22 M24 M25 M28 M30 M32 --skip-baseline --jobs 2``, on a copy of the table). A whole
``make mutants`` was then timed in the last ``.ci/run``.

In a ``.ci/run`` with the shared objects, the step took 19.4 minutes and 96.0 CPU minutes and
gave every row the status of the table. The seven top-level rows took 55 to 172 CPU seconds
each. The proofs of ``M05``, ``M08`` and ``M23`` took 1,019, 674 and 2,001 CPU seconds, because
assertions added at the ends of their files had changed the sources, and the table records the
digests of those runs.

The R input stage then moved the lines of ``M23`` and ``M24`` in ``rtl/awl_axi.sv``. Both rows
were run again on the new source (``python3 scripts/mutants.py run --rows M23 M24
--skip-baseline --jobs 2``): ``M24`` was killed by ``axi_errors``, and ``M23`` passed its tests
and was proved equivalent again, and the table records its new digest. In the last ``.ci/run``
the step reused 5 rows, ran the other 25 with the statuses of the table, and took 1.6 minutes and
11.2 CPU minutes.

The read ID rotation moved the lines of ``M23`` and ``M24`` again, and those of ``M07`` and ``M10``
in ``rtl/awl_mshr_trk.sv``, whose text did not change. ``M23`` and ``M24`` were run on the new
source with their baselines (``JOBS=3 python3 scripts/mutants.py run --rows M23 M24``), in 35.8
minutes and 56.0 CPU minutes beside two layouts: ``M24`` was killed by ``axi_errors``, and ``M23``
passed its tests and was proved equivalent again (2,705 CPU seconds with its tests), and the table
records its new digest. ``M07`` and ``M10`` were not run alone; they run in ``make mutants``.

Table
=====

The status column holds the result of the last run of each row.

.. csv-table::
   :file: ../dv/mutants.tsv
   :delim: tab
   :header-rows: 1
