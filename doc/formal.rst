=============
Formal proofs
=============

We check the three properties of the requirements on the whole slice, ``awl_top`` with
``SETS = 4``, ``WAYS = 4``, ``TRACKERS = 4``, ``WB_ENTRIES = 4`` and two credits in each of the RD,
WB and ST classes. Every unit is present and unchanged. The harness ``formal/awl_formal_top.sv``
drives the ports from a legal environment, and the checker ``formal/awl_formal_check.sv`` watches
the commit record, the tracker and write-back free vectors, the AXI write channels and the core
and stash ports. The checker keeps its own records, so a property never trusts the state that it
checks.

``make formal`` runs the four tasks of ``formal/awl.sby`` with SymbiYosys. Yosys reads the RTL
through ``rtl/awl.f`` with ``read_slang``, simulates the reset cycle and keeps its result as the
initial state (``sim -w``), so registers without a reset start from any value. Each task is a
bounded model check with ``abc bmc3`` on the bit-level model. Work directories go to
``build/formal/``.

Properties
==========

.. list-table::
   :header-rows: 1

   * - Task
     - Assertion
     - Says
   * - ``trk_line``
     - ``a_one_tracker_per_line``
     - no two open trackers hold the same line address. A tracker's line is taken from the
       commit that allocated it, and it is open while its bit of ``o_trk_free`` is low
   * - ``wb_lost``
     - ``a_wb_evict_written``
     - a commit that evicts a dirty line allocates a write-back entry for that line and reads the
       line into the entry's store
   * - ``wb_lost``
     - ``a_wb_install_evicts``
     - a line is installed over a dirty line only by a commit that evicts it
   * - ``wb_lost``
     - ``a_wb_hit_found``
     - a hit names a way that holds its line, so the shadow of the tag array stays exact
   * - ``wb_lost``
     - ``a_wb_aw_owed``
     - every AW is owed: its entry was allocated by a commit and has sent no AW since, and the
       address is the entry's line
   * - ``wb_lost``
     - ``a_wb_w_owed``
     - every W beat belongs to an accepted AW, two beats per burst in AW order, ``WLAST`` on the
       second
   * - ``wb_lost``
     - ``a_wb_b_owed``
     - every B names an entry whose AW and W have been sent and that has had no B yet
   * - ``wb_lost``
     - ``a_wb_free_after_b``
     - a write-back entry is freed only after its B
   * - ``progress``
     - ``a_rsp_within_bound``
     - a core request is answered within ``RSP_BOUND`` cycles of its acceptance (the second
       response beat of a read or reserved opcode, or the completion of a write)
   * - ``progress``
     - ``a_wb_within_bound``
     - a write-back entry gets its B within ``WB_BOUND`` cycles of the commit that allocated it
   * - ``reach``
     - ``a_reach_traffic``
     - expected to fail: one trace holds a dirty eviction, a B and a watched read answered

The shadow of the tag array holds, for every set and way, whether the way is valid, its line and
whether it is dirty. Allocations, hits, write hits, cleans, evictions and parity repairs update it
from the commit record alone. A parity repair drops a way without a write-back, which the interface
specification allows and logs, so it is not counted as a loss.

Together the ``wb_lost`` assertions say that no write-back is lost or duplicated. A dirty line
leaves the cache only into a write-back entry of its own line, every AW is owed by such an entry
and carries its line address, and an entry is freed only after one two-beat W burst and its B.
The data carried by W is not checked, because the harness ties the write data to zero. The
testbench scoreboard checks it. That every entry does send its AW and W is the bounded part,
``a_wb_within_bound``.

Environment
===========

.. list-table::
   :header-rows: 1

   * - Interface
     - Assumption
   * - reset
     - one reset cycle before the trace starts, never again
   * - ``i_slice_id``
     - any value, constant
   * - core and stash requests
     - any opcode, partition, source and tag, and a line address below 1,024 (32 of those lines
       map to the slice). A request is sent only with a credit of its class, counted as the
       interface specification says
   * - write data
     - two beats per accepted write in request order, held until taken, never held back for
       ``STALL`` cycles in a row while a beat is owed
   * - response and completion ready, AXI AW, W and AR ready
     - never low for ``STALL`` cycles in a row while valid is high
   * - hint ready
     - always high
   * - AXI R
     - at most one burst per ID, offered after a free delay of 0 to ``R_LAT`` cycles, bursts of
       different IDs in any order with their beats interleaved, ``RRESP`` free on every beat
   * - AXI B
     - offered 0 to ``B_LAT`` cycles after the last W beat, in any order, ``BRESP`` free
   * - APB
     - idle, so registers and the partition table keep their reset values and no maintenance runs
   * - watched request
     - its source and tag are not reused on its answer channel until it is answered

The harness uses ``STALL = 2``, ``R_LAT = 4`` and ``B_LAT = 4``. Data inputs are tied to zero and
data outputs are left open, so the data paths drop out of the model. The harness also asserts the
slice rules that this environment relies on: every credited request is accepted at once, and an
AR or AW never uses an ID whose burst is still open.

The ``progress`` task narrows the environment so that its bound fits in the depth that the
solver reaches: the stash port is idle, every ready is high, every response is OKAY, and no new
request is sent while the watched one is outstanding. Requests accepted before it, and their
write-backs and fills, are still in flight.

Results
=======

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth (cycles)
     - Result
     - Time
   * - ``trk_line``
     - ``abc bmc3``
     - 22
     - no counterexample, bounded
     - 5 min 11 s
   * - ``wb_lost``
     - ``abc bmc3``
     - 19
     - no counterexample, bounded
     - 8 min 11 s
   * - ``progress`` (``RSP_BOUND = 20``, ``WB_BOUND = 16``)
     - ``abc bmc3``
     - 27
     - counterexample at frame 26, see below
     - 8 min 3 s
   * - ``reach``
     - ``abc bmc3``
     - 26
     - fails as expected, goal reached at frame 23
     - 6 min 0 s

Run times are wall-clock times on a shared, loaded machine, including about four minutes per task
for Yosys to build the model. The depth counts cycles after the reset cycle. With a bound of
``RSP_BOUND`` cycles at depth ``D``, a request is checked in full when it is accepted by cycle
``D - RSP_BOUND - 1``.

The tasks keep counterexamples as AIGER witness files (``engine_0/trace.aiw``), because
replaying them through ``yosys-smtbmc`` does not match the memories of the bit-level model. A
waveform is made with ``yosys-witness aiw2yw`` and the task's ``model/design_aiger.ywa``, then
``sim -r <trace>.yw -scope awl_formal_top -vcd <file>`` on ``model/design_prep.il`` after
``flatten``.

The ``progress`` counterexample is a single read, alone in the slice:

- stimulus: a core read of line 0x48 is accepted in cycle 4, and nothing else is sent. Its AR
  leaves in cycle 13 and the memory offers R at the full delay of ``R_LAT`` cycles, in cycles 19
  and 20
- expected: the second response beat by cycle 24 (``RSP_BOUND = 20``)
- seen: the fill completes in cycle 21, the fill command leaves in cycle 23, the fill closes in
  cycle 25 and the first response beat appears in cycle 26

The slice does what its specification asks here, and the bound of 20 cycles is below the latency
of one read miss in this environment (22 cycles to the first beat). A bound that covers it needs
at least 24 cycles, and so a depth of at least 29 for the first request, which was not run. We
leave the task failing rather than raise the bound past the depth, where it could not fail.

Simulation
==========

The checker holds the same properties as concurrent SVA (``p_*``), which are compiled when
``FORMAL`` is not defined. It reaches no internal signal by itself, so the testbench instantiates
it beside ``u_dut`` and connects ``u_dut.commit``, ``u_dut.trk_free``, ``u_dut.wb_free`` and the
port signals. In simulation ``i_watch_core`` and ``i_watch_stash`` are tied high, so the checker
follows the next request accepted after the previous one was answered, and ``RSP_BOUND`` and
``WB_BOUND`` are 20,000 cycles. The testbench must not reuse a source and tag that is still
outstanding on the same answer channel.

We built the small configuration (16 sets, 4 ways, 8 trackers, 4 write-back entries) with the
checker added to the testbench and ran ``random_traffic`` (seeds 1 and 2),
``corner_read_wb_buffer``, ``reset_mid_traffic``, ``corner_stash_evict``, ``axi_errors``,
``review_maint_clean_done``, ``corner_wb_read_race`` and ``corner_last_resource`` (seed 1). All
nine runs passed and no checker assertion fired. A build with ``RSP_BOUND = 10`` stopped
``random_traffic`` on ``p_rsp_within_bound``, which shows that the assertions run. The full-size build and the other tests
have not been run with the checker.

Not proved
==========

- Nothing is proved unbounded. Every task is a bounded model check from reset. An ``abc pdr``
  run of ``a_one_tracker_per_line`` on an earlier form of the harness was stopped undecided after
  about 12 minutes, and k-induction was not tried, because the slice has no strengthening
  invariants written for it.
- The depths are short against the slice's latencies. The reach trace needs 23 frames for a
  dirty eviction, a B and an answered read, so the ``wb_lost`` run at depth 19 may hold no victim
  write-back that reaches its B.
- No response bound is established. The ``progress`` task fails on its own bound (see Results),
  and even a passing run would cover only the first requests, in the narrow environment of that
  task. The interface specification lets an entry wait 128 eligible cycles before it becomes
  urgent, so a bound that holds under any traffic is several hundred cycles, far past the depth
  that the solver reaches on the whole slice. The write-back bound ``WB_BOUND`` had no
  counterexample up to frame 25 of that run.
- APB is idle, so maintenance, partition table updates, enforcement modes, weights other than the
  reset values and error injection are not covered. Reset happens only before the trace.
- Line addresses are limited to the low 10 bits, and data values are not checked.
