=========================
Synthesis and layout note
=========================

The slice is built for ASAP7 at 480 MHz (2,083 ps) with the stock OpenROAD flow, from one flow
configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``). ``make synth``
synthesizes and times the full 2 MiB slice. ``make pnr`` lays out the 256 KiB build
(``SETS = 256``) unit by unit. The whole slice at 256 sets was 354,399 cells before the timing changes of this
release (``make netlist-check``, not run again since), and the specification lets a block past 40,000 cells be laid out by units or at reduced sizes. A unit
must still fit one layout on a 24 GB machine, which is about 60,000 ASAP7 cells, so a unit past
that is laid out by its sub-modules. Detailed routing also limits the die to about 150 um square
on such a machine (section "Detailed routing memory").

Flow
====

Yosys reads ``syn/awl_syn.f`` through the slang frontend. The list is the simulation list with
``rtl/prim/awl_ram_sp.sv`` replaced by ``syn/ram/awl_ram_sp.sv``, which tiles every array over
4,096 bits onto the one-port fakeram macros of the platform. The macro models at the end of the
list are for simulation and are not read by synthesis.

The two-port wrapper is swapped the same way. ``syn/ram/awl_ram_2p.sv`` replaces
``rtl/prim/awl_ram_2p.sv`` and tiles every array over 4,096 bits onto the 1R1W fakeregfile macros,
which have a per-bit write mask. For each shape it takes the macro whose tiling has the least total
area in the liberty views (82.4 um2 for ``fakeregfile_32x46``, 229.3 for ``fakeregfile_64x64``
and 275.2 for ``fakeregfile_128x64``), tiled in width and, past the macro depth, in depth with a
registered row select in front of the read mux. The line-buffer shapes of the data path
(16 x 256, 16 x 288 and 8 x 288) all land on ``fakeregfile_32x46``, in 6, 7 and 7 instances.
Those of 4,096 bits or less are kept in macros by the wrapper's ``ALWAYS_MACROS`` parameter. The
tracker payload is two RAMs of 64 x 58 and 64 x 56, each one ``fakeregfile_64x64``. A 64 x 128
test shape takes two, and
256 x 64 takes two rows of ``fakeregfile_128x64``. The liberty views time ``rdata_out`` only after a read, so the wrapper
keeps the last read word in a ``WIDTH``-bit register to hold ``o_rd_data`` between reads. They
say nothing about a read and a write of one address on the same edge. We take the macro to return
the old word there, as the simulation model does, and this must be confirmed for a real register
file before tape-out. The prim unit tests run the wrapper with the macro models at 32 x 256,
16 x 288, 16 x 576, 64 x 128, 96 x 90 and 256 x 64.

Two variables select what is built. Both are passed to the flow by the make targets.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``AWL_TOP``
     - ``awl_top``
     - module taken as the top: the slice, a unit (``awl_cfg``, ``awl_data``, ...) or any
       module below one (``awl_tagpipe_wbuf``, ``awl_mshr_trk``, ...)
   * - ``AWL_SETS``
     - 2048
     - set count of the slice, 256 for ``make pnr``

``SETS`` is passed to every top that declares it (``awl_axi`` and ``awl_stash`` do not). A few
sub-modules take a width that their parent derives from the set count, and ``syn/config.mk``
computes it the same way from ``AWL_SETS``:

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - At 256 sets
   * - ``awl_tagpipe_wbuf``
     - ``ROW_W`` (16 ways of a 42-bit line address less the set index, plus 11 state bits),
       ``ADDR_W`` (set index less the 2 bank bits)
     - 720, 6
   * - ``awl_tagpipe_decide``, ``awl_tagpipe_keys``
     - ``SET_W``
     - 8

The other parameters keep their defaults, which are the values the slice passes down, so a unit
or sub-module laid out alone is the one in the slice. The table must follow the RTL when a
parent changes how it derives a width.

After synthesis, ``make synth`` runs ``scripts/synth_timing.tcl`` on the netlist with an ideal
clock and ``scripts/synth_report.sh`` writes ``summary.txt``. The report fails if any port or
endpoint is unconstrained or if a figure is missing from the log. Gates lose their instance path
in technology mapping, so only the worst path, the failing endpoints, flops and macros are
grouped by unit.

``make pnr`` takes the units in turn, and ``make pnr-<module>`` takes one unit or sub-module.
Each is synthesized first. A top over 60,000 cells stops there with a message that it must be
laid out by its sub-modules, and so does a synthesis report without a cell count.
``make pnr-synth-<module>`` runs only this step. A top under the limit goes through the flow's
``grt`` target with every thread of the machine (``PNR_CORES``, ``nproc`` by default) and its
``finish`` target with at most four threads (``PNR_ROUTE_CORES_MAX``), because detailed routing
holds the most memory. Then ``syn/pnr_report.tcl`` loads the final database with the extracted
parasitics and fails the layout unless:

- every signal net with two or more pins has a wire,
- the router's final DRC report is empty,
- worst setup and hold slack are zero or more at the WC and at the BC corner.

``make pnr`` goes on to the next unit after a failure. It writes each unit's output to
``build/pnr/<unit>.log``, prints the cell count, routing and slack lines of each report, and fails
at the end if any unit failed.

Constraints
===========

The SDC sets a default on all inputs and all outputs and then narrows the slice ports by name,
so the same file fits the slice and each unit. A pattern that matches no port of the current top
is skipped. There are no false paths, multicycle paths or other timing exceptions.

.. list-table::
   :header-rows: 1

   * - Ports
     - Max delay (ps)
     - Reason
   * - ``i_clk``
     - period 2,083
     - the one clock
   * - all other ports (core, stash, hint, credits, slice ID, unit ports)
     - 600 in, 600 out
     - The mesh stop beside the slice registers both directions. A unit alone gets the same
       budget at the ports it shares with its neighbours.
   * - ``i_rst_n``
     - 600 in
     - The synchronizer flop sits beside the slice like the mesh stop. Its buffer tree is in the
       netlist, where it is timed, and it also drives the reset gates of the port handshakes,
       whose paths end at the output ports in the same cycle.
   * - ``i_axi_*``, ``o_axi_*``
     - 800 in, 800 out
     - The memory controller is reached across the chip interconnect.
   * - ``i_apb_*``, ``o_apb_*``, ``o_irq``
     - 1,040 in, 1,040 out
     - The peripheral bridge and the interrupt controller are placed away from the slice.

Every input has a minimum delay of 30 ps (fast-corner clock-to-output of the launching flop) and
every output a minimum delay of -20 ps (hold requirement of the capturing flop). Data inputs are
driven by a ``BUFx2`` and every output carries 4 fF. The reset keeps an ideal drive until its
buffer tree is built at placement.

Port delays are measured from the clock at a flop of the current top (``-reference_pin``), not
from ``i_clk``. The flops beyond each port hang on the same balanced clock tree, so after clock
tree synthesis they launch and capture with our insertion delay at each corner. Measured from
``i_clk``, every port-to-flop path of a unit alone would start about 120 ps (WC) ahead of the
capturing clock, and hold repair would need a buffer chain on every input bit. Before clock tree
synthesis the clock is ideal and the reference adds nothing, so ``make synth`` times the same
paths either way.

Note that the clock period is held in a variable named ``clk_period``. The flow reads that name
out of the SDC for the ABC delay target, and with any other name ABC maps without one.

A unit alone sees 600 ps on each side of a path that passes straight through it, which leaves
883 ps for its own logic. The unit budgets are a split of the cycle for layout. They do not
replace the full-size timing of ``make synth``, which times every path between units.

Results
=======

Full-size timing
----------------

Every run is ``make synth`` at full size, WC and BC corners, ideal clock, before clock tree and
hold repair. The first three read an earlier SDC in which the period variable had another name,
so ABC mapped without a delay target. The fourth run used the current SDC, and its log shows ABC
mapping with a 2,083 ps target. It gave the same netlist size and the same slack as the third.

.. list-table::
   :header-rows: 1

   * - Run
     - WNS (ps)
     - TNS (ps)
     - Failing endpoints
     - Worst hold (ps)
     - Cells
     - Flops
     - Macros
   * - first, before the data path was re-timed
     - -90
     - -86,268
     - 2,702, all in ``awl_data``
     - 13
     - 655,343
     - about 77,000
     - 416
   * - second, after the re-timing
     - -9
     - -9
     - 1, port to port
     - 13
     - 653,544
     - 76,692
     - 416
   * - third, with the registered ``RREADY`` select
     - 0 (worst slack +58)
     - 0
     - none
     - 13
     - 663,212
     - 77,780
     - 416
   * - fourth, current SDC
     - 0 (worst slack +58)
     - 0
     - none
     - 13
     - 663,212
     - 77,780
     - 416
   * - fifth, line buffers in RAM
     - -46,910
     - -32,764,710
     - 2,337, in ``awl_data``, ``awl_ingress`` and ``awl_axi``
     - -7
     - 526,292
     - 55,093 in the units
     - 480
   * - sixth, one RAM per beat and tracker payload in RAM
     - -440
     - -1,088,450
     - 3,615, in ``awl_mshr`` (3,608) and ``awl_ingress`` (7)
     - -7
     - 498,011
     - 51,510 in the units
     - 484
   * - seventh, allocation flags in ``awl_mshr``, registered credit frees, smaller tag pipeline
     - -199
     - -397
     - 2, in ``awl_ingress``
     - -7
     - 471,283
     - 47,323 in the units
     - 484
   * - eighth, full-line writes stored with every byte enable, registered fill flags
     - -3
     - -3
     - 1, in ``awl_ingress``
     - -7
     - 472,447
     - not kept
     - 484
   * - ninth, credit frees counted from the free vector, tracker fields loaded on allocation
     - 0 (worst slack +59)
     - 0
     - none
     - -7
     - 472,928
     - 47,453 in the units
     - 484
   * - tenth, R input stage and reset gates of the port handshakes, reset input at 1,040 ps
     - -284
     - -9,718
     - 38, all from ``i_rst_n`` to the APB and AXI outputs
     - -7
     - 476,877
     - 47,979 in the units
     - 484
   * - eleventh, the same RTL, reset input at 600 ps
     - 0 (worst slack +101)
     - 0
     - none
     - -7
     - 476,877
     - 47,979 in the units
     - 484
   * - twelfth, read IDs in rotation, fill buffer kept per tracker
     - 0 (worst slack +35)
     - 0
     - none
     - -7
     - 478,760
     - 48,503 in the units
     - 484
   * - thirteenth, hint stage of ``awl_stash``, shorter paths of ``awl_tagpipe`` and
       ``awl_ingress``
     - 0 (worst slack +53)
     - 0
     - none
     - -7
     - 481,384
     - 48,683 in the units
     - 484

The fifth run timed the RTL with the line buffers in RAM, each line buffer one RAM with a per-bit
write mask that selected the beat. The beat flop then drove the write mask of every macro column:
one inverter on 512 mask pins of the fill buffer copies (2,560 fF, 47 ns), the R beat flop of
``awl_axi`` on 514 loads, and the beat flop of each write-data buffer of ``awl_ingress`` on
1,312. Buffering does not rescue this before placement: ``repair_design`` on the unplaced netlist
resized 35 gates and inserted no buffer, and left the worst slack at -11,722 ps. Each of those
buffers is now one RAM per beat, written by its beat's enable (``ALWAYS_MACROS`` keeps the
halves in macros), so no mask follows the beat.

The sixth run has the per-beat RAMs and the tracker payload RAM of ``awl_mshr``. The mask paths
are gone, and two groups fail:

- 3,608 endpoints in the tracker state of ``awl_mshr``, worst -440 ps, from the forwarding window
  of ``awl_tagpipe`` (``win_trk_r``) through the commit decode to the per-tracker update. About
  800 ps of decode ends on one AND gate that drives 65 loads (294 fF, 2,089 ps slew, 979 ps), a
  net that the synthesized netlist leaves unbuffered. The same path had +462 ps before the
  tracker change. Buffering at placement, or a register on the decoded commit, is the fix to try
  next; neither was run.
- 7 endpoints of the credit counters of ``awl_ingress`` (``owed_r``), worst -318 ps, from
  ``i_creq_opcode``. The same path had +124 ps in the fourth run with the same RTL, so the
  difference is the mapping of this run.

The other units pass with 56 ps or more (``awl_data`` +56 ps, the port path ``i_axi_rid`` to
``o_axi_rready`` +56 ps, ``awl_tagpipe`` +249 ps).

The seventh run times the RTL after three changes: the tracker allocation is kept one cycle in
a flag per tracker instead of the next-state logic of ``awl_mshr`` (tracker notes, "Commit
timing"), ``awl_ingress_credit`` counts freed entries one cycle late, and ``awl_tagpipe`` has
one-row write buffers and state-only window entries. Both paths of the sixth run pass:
``awl_mshr`` has +162 ps (to the write mask of its reader RAM) and the credit counters are no
longer among the worst paths of ``awl_ingress``. Two endpoints fail:

- ``full_rd_r`` of the stash and core write-data buffers of ``awl_ingress``, worst -199 ps, from
  ``older_r`` of ``awl_data_fill`` through the fill waiting flags, the slot request and arbiter of
  ``awl_data`` to the slot read number ``i_slot_rd_slot``. 931 ps of logic ends on one inverter
  that drives 33 loads unbuffered (142 fF, 2,009 ps slew, 929 ps): the read address of the
  write-data macros and the 8-to-1 mux of the full-line flag into ``full_rd_r``. As in the sixth
  run, the synthesized netlist leaves a high-fanout net without buffers. The fix to try stores a
  full-line write with every byte enable set as each beat is written, so that the slot read
  needs no flag, and registers the fill ready and bank waiting flags of ``awl_data_fill`` from
  the next buffer state. Unit synthesis at 256 sets of that change, with ``awl_ingress`` timed
  against the driver and arrival of ``awl_data``, removes the two endpoints and leaves an
  estimated +174 ps at full size. It was timed at full size in the eighth run.

The other units pass: ``awl_data`` +19 ps, the port path ``i_axi_rid`` to ``o_axi_rready``
+31 ps, ``awl_tagpipe`` +220 ps, ``awl_mshr`` +162 ps, ``awl_part`` +569 ps.

The eighth run has both changes of that fix. The slot path passes, and one endpoint fails by
3 ps: ``i_creq_opcode`` through the accept decode and the next state of a WB entry to the
registered free of ``awl_ingress_credit`` (``free_now_r``). An inverter on 15 loads (71 fF) takes
461 ps of it, again a net that the synthesized netlist leaves unbuffered. The other units pass
(``awl_data`` +260 ps, ``awl_mshr`` +240 ps, ``awl_tagpipe`` +178 ps, the port path +55 ps).
The build folder of this run was lost before its flop count was copied out.

The ninth run timed the RTL before the R input stage and the reset gates. The credit counter now takes a free as the
difference between the free vector and its copy of the previous cycle (ingress unit note,
"Timing"), so the entry next state is off the path, and ``awl_mshr`` loads the tracker fields only
into the tracker that a commit allocates. No endpoint fails at either corner. The worst path per
unit:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Flops
     - Path
   * - ``awl_axi``
     - 601
     - 1,719
     - ``i_axi_rid`` to a read ID tracker FIFO count
   * - ``awl_cfg``
     - 315
     - 918
     - ``i_apb_paddr`` to the table write strobe
   * - ``awl_data``
     - 207
     - 18,519
     - a bank queue count to the slot release
   * - ``awl_ingress``
     - 128
     - 7,125
     - ``i_creq_opcode`` to the answer flag of an entry
   * - ``awl_mshr``
     - 239
     - 6,299
     - tracker state to the write mask of the reader RAM
   * - ``awl_part``
     - 585
     - 2,240
     - tracker state to the occupancy counters
   * - ``awl_stash``
     - 725
     - 2,327
     - the slot release of ``awl_data`` to the hint queue
   * - ``awl_tagpipe``
     - 332
     - 8,306
     - the P3 operation to the P4 row
   * - output ports
     - 59
     -
     - ``i_axi_rid`` to ``o_axi_rready``

The slice has 484 macros. The timing script of this run counted only the fakeram macros of
each unit (416, in ``awl_data`` and ``awl_tagpipe``), so the table leaves macros out.
``scripts/synth_timing.tcl`` now counts the register file macros too, and has not been run
since. The worst hold slack is -7 ps before clock tree synthesis and hold repair, as in every run since
the fifth. Timing is with an ideal clock, and the full slice has not been placed or routed.

The tenth and eleventh runs timed the RTL with the R input stage of ``awl_axi`` and the gates
that hold every port handshake low from the first cycle of a reset. In the tenth run, with the
reset input at 1,040 ps, the 38 failing endpoints were the gated outputs: the APB outputs by up to
284 ps and four AXI outputs by 33 to 46 ps. The reset reached the gates through five buffers of
the synthesized tree (287 ps), and 1,040 ps of reset plus the 800 ps or 1,040 ps output budget
leave 243 ps or 3 ps for them. That budget counted the reset's buffer tree twice, once in the port
delay and once in the netlist, so the SDC now gives the reset the 600 ps of the mesh inputs
(section "Constraints"). The eleventh run, on the same RTL with that SDC, had no failing endpoint
at either corner (worst +101 ps, in ``awl_ingress``).

The twelfth run timed the RTL before the timing changes of this release, in which ``awl_axi`` gives read IDs in rotation and
keeps whole tracker numbers per ID, and each tracker of ``awl_mshr`` keeps the read ID of its
fill. It had no failing endpoint at either corner. The worst path per unit:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Flops
     - Path
   * - ``awl_axi``
     - 569
     - 2,509
     - ``i_axi_rid`` to a read ID tracker FIFO count
   * - ``awl_cfg``
     - 268
     - 918
     - ``i_apb_paddr`` to the table write strobe
   * - ``awl_data``
     - 251
     - 18,519
     - the load flag of a bank to the slot release
   * - ``awl_ingress``
     - 35
     - 7,125
     - ``i_creq_opcode`` to the state of an entry
   * - ``awl_mshr``
     - 320
     - 6,559
     - tracker state to the write mask of the reader RAM
   * - ``awl_part``
     - 634
     - 2,240
     - tracker state to the occupancy counters
   * - ``awl_stash``
     - 678
     - 2,327
     - the slot release of ``awl_data`` to the hint queue
   * - ``awl_tagpipe``
     - 341
     - 8,306
     - the P3 operation to the P4 row
   * - output ports
     - 161
     -
     - ``i_rst_n`` through the reset gate to ``o_apb_prdata``

``awl_ingress`` did not change since the eleventh run. Its worst path ended at the answer flag of
an entry there (+101 ps) and ends at the state of an entry here (+35 ps), from the same input, so
the difference lies in how the synthesis mapped the logic of the whole slice. The reset gates sit
in ``awl_top``, so no unit layout contains them, and this run times the reset tree as synthesis
built it, before placement (README, known issues).

The thirteenth run times the RTL of this release, with the hint stage of ``awl_stash`` and the
shorter paths of ``awl_tagpipe`` and ``awl_ingress`` (section "Timing repairs" below). It has no
failing endpoint at either corner. The worst path per unit:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Flops
     - Path
   * - ``awl_axi``
     - 559
     - 2,509
     - ``i_axi_rid`` to a read ID tracker FIFO count
   * - ``awl_cfg``
     - 214
     - 918
     - ``i_apb_paddr`` to the table write strobe
   * - ``awl_data``
     - 208
     - 18,519
     - the load flag of a bank to the slot release
   * - ``awl_ingress``
     - 359
     - 7,124
     - the load flag of a data bank to the read address of a write-data register file
   * - ``awl_mshr``
     - 53
     - 6,559
     - tracker state to the write mask of the reader RAM
   * - ``awl_part``
     - 640
     - 2,240
     - tracker state to the occupancy counters
   * - ``awl_stash``
     - 939
     - 2,425
     - tracker state to a pending hint
   * - ``awl_tagpipe``
     - 606
     - 8,389
     - the P3 newest-entry flag to the P4 row
   * - output ports
     - 156
     -
     - ``i_rst_n`` through the reset gate to ``o_apb_pslverr``

The RTL of ``awl_mshr`` did not change since the twelfth run, in which the same path had +320 ps,
so the difference lies in how the synthesis mapped the whole slice.

Worst setup path ending in each unit in the second run:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Flops
     - Macros
     - Path
   * - ``awl_axi``
     - 556
     - 1,687
     - 0
     - ``i_axi_rid`` to a read ID tracker FIFO count
   * - ``awl_cfg``
     - 343
     - 918
     - 0
     - ``i_apb_paddr`` to ``o_apb_prdata``
   * - ``awl_data``
     - 470
     - 33,186
     - 384
     - ``i_rst_n`` to a bank response FIFO
   * - ``awl_ingress``
     - 42
     - 13,947
     - 0
     - ``i_rst_n`` to ``owed_r``
   * - ``awl_mshr``
     - 428
     - 9,817
     - 0
     - tracker state to tracker state
   * - ``awl_part``
     - 460
     - 2,240
     - 0
     - tracker state to the occupancy counters
   * - ``awl_stash``
     - 674
     - 2,327
     - 0
     - slot release to the hint queue
   * - ``awl_tagpipe``
     - 247
     - 12,570
     - 32
     - ``p3_op_r`` to the forwarding window row
   * - output ports
     - -9
     - 
     - 
     - ``i_axi_rid`` to ``o_axi_rready``

The one failing path of the second run goes from ``i_axi_rid`` through the per-ID select of
``r_burst_r`` and ``i_fill_buf_busy`` in ``awl_axi`` to ``o_axi_rready``. It gets 483 ps between
the two AXI budgets and needs 492 ps. The RTL now registers one accept bit per read ID, and
``o_axi_rready`` only selects it by ``i_axi_rid`` (finding T1 of the design review). In the third
and fourth runs that path has +58 ps, the worst of the slice. That select still made a
combinational path from an AXI input to an AXI output, which AXI4 does not allow, and from the
tenth run on ``RREADY`` comes from the flops of the R input stage. The next nine setup paths of the fourth run all end in the credit
counters of ``awl_ingress`` (``owed_r``), from ``i_rst_n`` (+90 to +127 ps) and from
``i_creq_opcode`` (+124 to +234 ps). The worst hold path is ``i_rst_n`` to the ``o_axi_bready``
flop of ``awl_axi`` (+13 ps), followed by the ``o_apb_prdata`` flops to their ports (+27 ps).
Worst setup path ending in each unit in the fourth run:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Flops
     - Path
   * - ``awl_axi``
     - 629
     - 1,719
     - ``i_axi_rid`` to a read ID tracker FIFO count
   * - ``awl_cfg``
     - 291
     - 918
     - ``i_apb_paddr`` to ``o_apb_prdata``
   * - ``awl_data``
     - 449
     - 33,186
     - fill buffer bank select to the write-back line store
   * - ``awl_ingress``
     - 90
     - 15,003
     - ``i_rst_n`` to ``owed_r``
   * - ``awl_mshr``
     - 409
     - 9,817
     - ``i_rst_n`` to tracker state
   * - ``awl_part``
     - 495
     - 2,240
     - tag pipeline window tracker to the occupancy counters
   * - ``awl_stash``
     - 707
     - 2,327
     - ``i_rst_n`` to a hint queue count
   * - ``awl_tagpipe``
     - 267
     - 12,570
     - ``p3_eq_r`` to the forwarding window row
   * - output ports
     - 58
     -
     - ``i_axi_rid`` to ``o_axi_rready``

Size at 256 sets
----------------

Cell counts of the 256-set slice come from the flow's synthesis step with ``AWL_SETS=256`` and
``SYNTH_HIERARCHICAL=1``, which keeps every unit as its own module. The four small units were
also synthesized alone as the top (``AWL_TOP``), as ``make pnr`` does.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells in the slice
     - Flops
     - Macros
     - Cells alone
   * - ``awl_cfg``
     - 5,854
     - 915
     - 0
     - 5,898
   * - ``awl_axi``
     - 7,881
     - 1,687
     - 0
     - 8,121
   * - ``awl_stash``
     - 17,662
     - 2,327
     - 0
     - 18,468
   * - ``awl_part``
     - 23,249
     - 2,240
     - 0
     - 23,300
   * - ``awl_tagpipe``
     - 79,177
     - 13,373
     - 12
     - 53,168, after its row storage was cut (see below)
   * - ``awl_mshr``
     - 81,482
     - 9,664
     - 0
     - not run
   * - ``awl_ingress``
     - 89,031
     - 14,404
     - 0
     - not run
   * - ``awl_data``
     - 238,142
     - 33,126
     - 48
     - not run
   * - slice
     - 542,478
     - 77,736
     - 60
     -

The table is from before the line buffers moved into RAM. The same hierarchical synthesis of the
RTL with the line buffers in RAM, one RAM per line (``make netlist-check``), gave 409,802 cells.

Layout decision
---------------

The 256-set slice is past 40,000 cells, so ``make pnr`` takes the units one at a time at the
256-set parameters. A unit must also fit one layout on a 24 GB machine, about 60,000 cells. The
line buffers moved into RAM, and ``awl_mshr`` moved its tracker payload into RAM (the tracker unit
note). Synthesized alone at 256 sets (``make pnr-synth-<module>``), the units that were past the
limit now measure:

.. list-table::
   :header-rows: 1

   * - Module
     - Cells alone
     - Laid out
   * - ``awl_data``
     - 128,190
     - by its sub-modules
   * - ``awl_data_bank``, one of four
     - 24,505
     - whole
   * - ``awl_data_fill``
     - 12,708
     - whole
   * - ``awl_data_store``
     - 9,633
     - whole
   * - ``awl_data_rsp``
     - 3,776
     - whole
   * - ``awl_ingress``
     - 53,904
     - whole
   * - ``awl_mshr``
     - 46,455 (75,678 before the payload RAM)
     - whole
   * - ``awl_tagpipe``
     - 53,168 (79,615 before the row storage cut)
     - whole

The ``awl_data`` and ``awl_data_bank`` figures are from the RTL with one line buffer RAM per
line, before the split by beat. The ``awl_data_fill``, ``awl_data_store``, ``awl_ingress`` and
``awl_mshr`` figures are from the RTL of this release. ``awl_data`` is
laid out as its four kinds of sub-module, one bank standing for all four, which leaves about
4,000 cells of its own arbiters and FIFOs without a layout.

``awl_tagpipe`` was past the limit while it held whole 16-way tag rows of 720 bits in its stage
registers, its forwarding window and two slots of each of its four row write buffers (79,615
cells with 13,379 flops). Each buffer now holds one row, and the window keeps the state bits and
the one changed tag of each entry, with a whole row only in P4 for the row write. The tag pipeline
note gives the reasons, and the eviction proof was redone for these registers. Synthesized alone
at 256 sets on the RTL of this release (``make pnr-synth-awl_tagpipe``):

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Flops
     - Macros
   * - ``awl_tagpipe``
     - 53,168
     - 8,780
     - 12
   * - ``awl_tagpipe_decide``
     - 12,028
     - 0
     - 0
   * - ``awl_tagpipe_wbuf``
     - 4,256
     - 727
     - 0

``awl_tagpipe`` is laid out whole. Its layouts have not finished detailed routing (see Unit
layouts). ``awl_tagpipe_decide`` and ``awl_tagpipe_keys`` have no clock, so they cannot be laid
out alone.

Unit layouts
------------

Each unit is laid out alone at 256 sets with ``AWL_TOP`` set to the unit and ``AWL_SETS=256``,
and then checked by ``syn/pnr_report.tcl``. Slack is after routing with extracted parasitics and a
propagated clock. Cell counts leave out taps, fillers and decaps (the die of ``awl_data_rsp`` is
sized for its pins, so the flow fills it with about 22,600 decaps). The last column says on which
RTL and settings each figure was taken. Units whose row says "earlier run" were not laid out again
after the changes of this release to ``syn/config.mk``, the Makefile, ``awl_stash``,
``awl_tagpipe`` and ``awl_ingress``. None of those changes touches their RTL, their die or their
setup margin.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Result
     - Run
   * - ``awl_cfg``
     - 6,903
     - 162 / 108
     - 316 / 42
     - passed, no unrouted net, no DRC
     - earlier run, laid out with an earlier SDC that measured port delays from ``i_clk`` and timed
       again with the current SDC. It still carries the 650 hold buffers of that run.
   * - ``awl_axi``
     - 13,166
     - 296 / 42
     - 790 / 32
     - passed, no unrouted net, no DRC
     - earlier run on the RTL of this release, three threads, 84 minutes
   * - ``awl_stash``
     - 14,193
     - 511 / 91
     - 718 / 48
     - passed, no unrouted net, no DRC
     - this release, with the hint stage and a 50 ps setup margin
   * - ``awl_part``
     - 21,600
     - 50 / 81
     - 438 / 42
     - passed, no unrouted net, no DRC
     - this release, die at 30%, 71 minutes of detailed routing with three threads at 8.4 GB
   * - ``awl_tagpipe``
     - 
     - +28.6 setup after global routing on the RTL before its one-hot selects, -270.2 on the RTL of this release
     -
     - failed, detailed routing killed by the out-of-memory handler
     - this release, die at 30% (296 um), four threads; killed at 23.8 GB at 10% of the first routing pass. The run before, on the earlier RTL, was stopped at 11.0 GB in the same pass
   * - ``awl_mshr``
     - 45,997
     - 84 / 56
     - 763 / 21
     - passed, no unrouted net, no DRC after eight routing passes
     - earlier run, die at 30%, on the RTL of this release less one comment and one assertion,
       3 hours 25 minutes with four threads, detailed routing at 17.8 GB
   * - ``awl_ingress``
     - INGRESS_CELLS
     - INGRESS_WC
     - INGRESS_BC
     - INGRESS_RESULT
     - INGRESS_RUN
   * - ``awl_data_bank``
     -
     - +94.8 setup and +23.5 hold after global routing
     -
     - failed, detailed routing killed by the out-of-memory handler
     - this release (RTL unchanged), die at 40%; killed at 19.1 GB at 20% of the first routing pass
       with one thread, and at 19.0 GB with two
   * - ``awl_data_fill``
     - 16,155
     - 33 / 68
     - 330 / 23
     - passed, no unrouted net, no DRC
     - earlier run, four threads, detailed routing at 12.2 GB
   * - ``awl_data_store``
     - 11,889
     - 385 / 43
     - 660 / 12
     - passed, no unrouted net, no DRC
     - earlier run, detailed routing at 8.4 GB
   * - ``awl_data_rsp``
     - 6,923
     - 180 / 48
     - 321 / 31
     - passed, no unrouted net, no DRC
     - earlier run

Detailed routing memory
~~~~~~~~~~~~~~~~~~~~~~~

The detailed router's memory grows with the die area. ``awl_stash`` (75 um die) peaked at 5.4 GB
and ``awl_part`` (98 um) at 8.4 GB, about 0.9 GB per 1,000 um2 of die. ``awl_data_bank`` (269 um)
reached 6.3 GB at 10% of its first pass and 17.3 GB at 20% with one thread (6.4 and 17.5 GB with
two). A third run of it on the same RTL and settings again reached 6.3 GB at 10% with no
violation, and was stopped at 8.1 GB to leave the memory to the ``awl_ingress`` layout.
``awl_tagpipe`` (296 um) reached 11.0 GB at 10% with two threads on the earlier RTL, and 23.8 GB
with four on the RTL of this release. In the OpenROAD source (``FlexDR::optimizationFlow`` in
the public repository, read for this, not the build installed here), the first pass creates a
worker for every tile of the die, runs them in four interleaved groups of up to 1,024 workers,
and keeps every worker of a group, with its results, until the whole group has ended. That would
make the peak follow the area of a quarter of the die, which fits the figures above; the memory
held by one worker was not measured. Neither ``detailed_route`` nor the flow has a setting for the
group size. On a 24 GB machine a die of more than about 150 um square does not finish detailed
routing. The die of ``awl_data_bank`` is set by its RAM macros, which take 22,344 um2 of its
28,453 um2. At 60% utilization the macro placer found no tiling for them (MPL-0003), so it stays
at 40%. The design area of ``awl_tagpipe`` alone is 25,881 um2, more than a 150 um die holds.

Timing repairs
~~~~~~~~~~~~~~

The tightest paths of three units were cut in the RTL, and their layouts repair setup with a
margin (``AWL_SETUP_MARGIN_<unit>`` in ``syn/config.mk``):

- ``awl_stash`` had about 1,470 ps of logic and wire from the ``i_slot_release_slot`` port
  (600 ps input budget) through the pending hint read and the line match into the hint queue. It
  was +0.55 ps after global routing and negative after detailed routing. The released hint now
  goes through a stage register before the match (stash and partition note, section "Hint
  queue"). Synthesized alone, its worst slack went from 497 to 583 ps with an ideal clock, and the
  path from the slot port from 497 to 946 ps.
- ``awl_tagpipe`` had +1.2 ps after global routing, on the P3 forwarding, pick and state parity
  path into ``p4_row_r``. The P3 select, the pick and the replay check now work on one-hot
  selects (tag pipeline note, section "Timing"). Its worst slack alone went from 273.8 to
  328.6 ps with an ideal clock, and from the same P3 start to ``p4_row_r`` from 278.5 to 435.7 ps.
  In its layout the worst path after global routing became the one from the ``i_trk_free`` port
  to the ``o_commit`` port (-270.2 ps). That path has only the 883 ps that the two 600 ps port
  budgets leave, and on a 296 um die its pins and logic sit far apart. The layout of the earlier
  RTL met it, with +28.6 ps on the P3 path.
- ``awl_ingress`` had +35 ps in the full-size synthesis, from ``i_creq_opcode`` to the state of an
  entry, and its layout ended global routing at -10.7 ps. The lowest free entry of each class is
  now found from the entry state alone and the opcode only chooses between the two, the same-line
  shadow of an entry takes the issue compare whether or not the op issued and the P1 valid
  confirms it a cycle later, and the order within a class is found for every pair of entries
  beside the eligibility (ingress note). The full-size synthesis now gives ``awl_ingress`` +359 ps,
  and its layout ended global routing at +30.5 ps, on the 50% die with 2 um halos.

Netlist checks
==============

``make netlist-check`` synthesizes the 256-set slice with the flow's ``synth`` target and the
same configuration, with one difference: ``SYNTH_HIERARCHICAL=1`` keeps the unit boundaries. The
testbench drives its reference model from the commit record and checks the free tracker and
write-back entry lists, which in the RTL are nets of ``awl_top``. Flat synthesis leaves those
nets without names, while the hierarchical netlist still has them as the ports ``o_commit`` of
``u_tagpipe`` and ``o_free`` of ``\u_mshr.u_trk`` and ``\u_mshr.u_wb`` (synthesis dissolves
``awl_mshr`` and its sub-modules keep escaped names). The testbench reads them there when
``AWL_NETLIST`` is defined. The tag rows of a netlist are spread over macro tiles, so the
quiescent check of the tag rows against the model is skipped in that build, and the other
quiescent checks still run. ``dv/netlist/run.sh`` then runs three checks:

- Cell models. ``dv/netlist/asap7_cell_models.sv`` holds plain models of the ASAP7 RVT cells,
  generated by ``scripts/asap7_cell_models.py`` from the functions in the platform's Liberty
  files: a continuous assignment per output, and an ``always`` block per flop or latch.
  ``dv/netlist/cell_check.py`` writes a testbench that drives every cell type of the netlist
  through all its input values, or through 256 random steps with the clock and the data taking
  turns for a sequential cell. It runs in Icarus once on the platform's own cell models and once
  on the generated ones, and the two outputs must be equal.
- ``smoke_paths`` with seed 1 in Verilator, on the netlist with the generated cell models and the
  macro models of ``syn/ram``. ``dv/netlist/expand_cells.py`` first replaces every cell instance
  by the body of its model, with the pins renamed to the connected nets. The unit modules, the
  macro instances and every net name stay as synthesis wrote them. Flops start from random values
  (``--x-initial unique`` and ``+verilator+rand+reset+2``), as in ``make test``. This is a
  zero-delay, two-state check of the function.
- A start from X in Icarus (``dv/netlist/awl_netlist_xcheck.sv``), on the platform's own cell
  models, which keep their handling of X. Every flop and RAM word starts unknown, every input is
  idle and known, and reset is held for 8 cycles. For 200 cycles after reset, past the 64-cycle
  tag walk and the credit returns, every valid and ready, the three credit returns, the AXI valids
  and readies, ``PREADY``, ``PSLVERR`` and the interrupt must be 0 or 1.

The script prints the wall time and peak memory of each build and run. The target runs outside
CI because the synthesis alone takes 40 minutes to three hours on a shared machine.

Verilator cannot take the netlist as the platform gives it. Its cell models are UDP tables with
specify blocks, and with them the build was killed by the out-of-memory handler at 10 GB after
100 minutes. Plain cell models are not enough either, because Verilator inlines each of the
410,000 cell instances into its unit. On the 72,802-cell tracker module alone, the inlining pass
took 94 s of a 210 s front end, and the build of the whole slice with the generated models as
separate modules was stopped after 27 minutes at 3.8 GB with no output. The same tracker module
with its cells expanded took 55 s of CPU and 525 MB instead of 150 s and 1,150 MB. We also tried
letting Yosys read the Liberty cells and flatten them into its internal gates. That gave 240,064
gates for the 72,802 cells and 1.6 GB in Verilator, so the expansion is done by the script
instead, one assignment per cell output. ``--timing`` stays, because the testbench waits on
delays and events.

Figures
-------

``make netlist-check`` on the RTL before the timing changes of this release (hint stage of
``awl_stash``, shorter paths of ``awl_tagpipe`` and ``awl_ingress``), with read IDs in rotation,
synthesized the
256-set slice to 354,399 cells, and all 75 cell types of the netlist gave the same outputs on both
sets of cell models. That run took its testbench from the same tree, in which the reference model
still checked ``ARID`` against the tracker number mod 16, so ``smoke_paths`` on the netlist failed
on that check alone (15 ARs, each with the ID of the rotation) and the start from X passed. We then
ran ``dv/netlist/run.sh`` on the same netlist from a later tree, whose model checks the
rotation, and it printed PASS for all three checks, beside the ``awl_mshr`` layout and test runs on
8 cores. The RTL of the two trees differs only in assertions and comments. The first figures
column is that run. The second is the run on the RTL before the R input stage and the reset gates
(349,602 cells, load average 10 to 24), which also passed all three checks. The run in between,
with the R stage and the gates (352,375 cells), passed as well.

.. list-table::
   :header-rows: 1

   * - Step
     - This release, wall time and peak memory
     - RTL before the R stage, wall time and peak memory
   * - Cell model check
     - under 1 minute
     - under 1 minute
   * - Verilator front end
     - 350 s, 2,988 MB
     - 412 s, 2,882 MB
   * - C++ compile at ``-O0``
     - 323 s, 1,620 MB
     - 716 s, 1,112 MB per compiler
   * - ``smoke_paths``, seed 1
     - 33 s, 35 MB
     - 38 s, 33 MB
   * - Start from X, Icarus build
     - 73 s, 3,717 MB
     - 107 s, 3,668 MB
   * - Start from X, run
     - 67 s, 1,287 MB
     - 91 s, 1,269 MB

An earlier netlist with the tracker payload still in flops (409,802 cells) was the first run of
``dv/netlist/run.sh``. There ``smoke_paths`` ran 8,900 cycles (89 us at the testbench's 10 ns
clock) with 4,133 commits, 17 write-backs and no error in the checker or the model.

Before ``run.sh`` was settled, a build by hand on the earlier netlist with the same options and
the model compiled at ``-O1`` took 513 s in Verilator, 37 minutes in the C++ compiler and 44 s (22 s of CPU) for the
test, which also passed. The unoptimized model is twice as slow, and its compile takes half the
time, so ``run.sh`` uses ``-O0``.

Every run passed the start from X, with all 19 control outputs 0 or 1 in each of the 200
cycles, as did the netlist of the RTL before the line buffers moved into RAM (550,350 cells).

Not run
=======

- Timing of the 256-set slice as a whole.
- Layouts that finished routing for ``awl_stash``, ``awl_part``, ``awl_mshr``, ``awl_tagpipe``,
  ``awl_ingress``, ``awl_data_bank`` and ``awl_data_fill``.
- Clock tree, hold repair and routing of the full-size slice. Its hold figure is before clock
  tree synthesis.
- Any test other than ``smoke_paths`` with seed 1 on a netlist.
