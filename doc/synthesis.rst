=========================
Synthesis and layout note
=========================

The slice is built for ASAP7 at 480 MHz (2,083 ps) with the stock OpenROAD flow, from one flow
configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``). ``make synth``
synthesizes and times the full 2 MiB slice. ``make pnr`` lays out the 256 KiB build
(``SETS = 256``) unit by unit. The whole slice at 256 sets is 542,478 cells, and the
specification lets a block past 40,000 cells be laid out by units or at reduced sizes. A unit
must still fit one layout on a 24 GB machine, which is about 60,000 ASAP7 cells, so a unit past
that is laid out by its sub-modules.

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
(32 x 256, 32 x 288, 16 x 288, 16 x 576 and 8 x 576) all land on ``fakeregfile_32x46``, in 6, 7,
7, 13 and 13 instances, while 64 x 128 takes two ``fakeregfile_64x64`` and 256 x 64 two rows of
``fakeregfile_128x64``. The liberty views time ``rdata_out`` only after a read, so the wrapper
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

``make pnr`` takes the eight units in turn, and ``make pnr-<module>`` takes one unit or
sub-module. Each is synthesized first. A top over 60,000 cells stops there with a message that
it must be laid out by its sub-modules, and so does a synthesis report without a cell count.
``make pnr-synth-<module>`` runs only this step. A top under the limit goes through the flow's
``finish`` target, and then ``syn/pnr_report.tcl`` loads the final database with the extracted
parasitics and fails the layout unless:

- every signal net with two or more pins has a wire,
- the router's final DRC report is empty,
- worst setup and hold slack are zero or more at the WC and at the BC corner.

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
     - 1,040 in
     - A synchronizer flop and a buffer tree get half of the cycle.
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
``o_axi_rready`` only selects it by ``i_axi_rid`` (finding T1 of the design review). A skid
register on R would also have fixed the path, but it would refuse second beats while a first beat
waits, which the specification does not allow. In the third and fourth runs that path has
+58 ps, the worst of the slice. The next nine setup paths of the fourth run all end in the credit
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

Layout decision
---------------

The 256-set slice is past 40,000 cells, so ``make pnr`` takes the units one at a time at the
256-set parameters. A unit must also fit one layout on a 24 GB machine, about 60,000 cells.
``awl_cfg``, ``awl_axi``, ``awl_stash``, ``awl_part`` and ``awl_tagpipe`` are under that size
and are laid out whole. The other three are over it because of state held in flops:

- ``awl_data`` keeps the 16 fill buffers and the 16-line write-back line store in flops
  (``awl_data_fill`` 67,476 cells and ``awl_data_store`` 58,013 cells at 256 sets), beside four
  bank response FIFOs and the tiling logic of the RAM wrapper.
- ``awl_ingress`` keeps the line data of the WB and ST classes in flops, 25,607 cells for each
  class buffer.
- ``awl_mshr`` keeps 64 trackers with their reader lists in flops.

The line buffers of ``awl_data`` and ``awl_ingress`` are wide, written a line at a time and read
a beat at a time, so they are moving into RAM. A unit still past 60,000 cells after that is laid
out by its sub-modules, with ``AWL_TOP`` naming the sub-module.

The synthesis of ``make netlist-check`` keeps every module over about 1,000 gate equivalents,
so its report gives the sub-module sizes inside the 256-set slice (550,350 cells in all). For
the two units that are not changing now:

.. list-table::
   :header-rows: 1

   * - Module
     - Cells in the slice
   * - ``awl_tagpipe``, its own logic
     - 17,467
   * - ``awl_tagpipe_decide``
     - 12,958
   * - ``awl_tagpipe_wbuf``, each of four
     - 9,990
   * - ``awl_tagpipe_keys``
     - 5,144
   * - ``awl_mshr_trk``
     - 72,683
   * - ``awl_mshr_wb``
     - 6,396

The ``awl_tagpipe`` rows are from before its row storage was cut. It then held whole 16-way tag
rows in flops at every stage, three in the forwarding window and two in each of the four row
write buffers, and was 79,615 cells with 13,379 flops alone. Each buffer now holds one row, and
the window keeps the state bits and the one changed tag of each entry, with a whole row only in
P4 for the row write. The tag pipeline note gives the reasons. Synthesized alone at 256 sets
(``make pnr-synth-<module>``):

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

``awl_tagpipe`` is under the 60,000 cells of one layout and is laid out whole. Its layout has
not been run. ``awl_tagpipe_decide`` has no clock port, so ``make
pnr-synth-awl_tagpipe_decide`` stops when the flow reads the SDC, after the cell count has been
written, and the module cannot be laid out alone. ``awl_tagpipe_keys`` has no clock port either
and was not run.

``awl_mshr`` cannot be laid out by its sub-modules today. Synthesized alone at 256 sets (``make
pnr-synth-awl_mshr_trk``), ``awl_mshr_trk`` is 72,190 cells with 8,705 flops, and its only
sub-modules are three small ``awl_mshr_pick`` arbiters. Its state is 64 tracker records, each
written and read through a tracker index and partly compared on every lookup. The reader lists
(3,584 flops, four 14-bit readers per tracker) and the line addresses (2,688 flops, searched by
line on every lookup) are the bulk of it. The reader lists are under the 4,096 bits above which the
RAM wrapper maps an array onto macros, and the line addresses are searched every cycle, which a
RAM cannot do, so the unit needs an RTL change before it can be laid out. ``awl_mshr_wb`` is 6,881 cells alone.

Unit layouts
------------

Each unit is laid out alone at 256 sets through the flow's ``finish`` target with ``AWL_TOP``
set to the unit, ``AWL_SETS=256`` and two threads, and then checked by ``syn/pnr_report.tcl``.
Slack is after routing with extracted parasitics and a propagated clock.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout, without taps and fillers
     - Unrouted nets
     - Router DRC
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Result
     - Run time
   * - ``awl_cfg``
     - 6,903
     - 0
     - 0
     - 162 / 108
     - 316 / 42
     - passed
     - not recorded
   * - ``awl_axi``
     - 9,123
     - 0
     - 0
     - 80 / 61
     - 296 / 42
     - passed
     - not recorded
   * - ``awl_stash``
     -
     -
     -
     - +0.55 setup after global routing
     -
     - not finished, in detailed routing
     - more than 2 hours on a loaded machine
   * - ``awl_part``
     -
     -
     -
     - +69 setup after global routing
     -
     - not finished, in detailed routing
     - more than 2 hours on a loaded machine

``awl_stash`` and ``awl_part`` were laid out two at a time with two threads each, on a machine
shared with other builds (load average near 30 on 8 cores), which is why global routing alone
took about an hour. The tight path of ``awl_stash`` starts at the ``i_slot_release_slot`` port,
which has a 600 ps input budget, and runs through the slot release and the hint queue line match
into ``queue_r``, about 1,470 ps of logic and wire. An earlier layout of the same unit had +0.5 ps
at the same stage.

``awl_cfg`` was laid out with an earlier SDC that measured port delays from ``i_clk``. Its
routed database was then timed with the current SDC, which gives the slack in the table. Under
the earlier SDC hold was 20 ps (WC) and 16 ps (BC), and the layout still carries the 650 hold
buffers that clock tree synthesis inserted for it.

The first layout of ``awl_axi`` used the same earlier SDC and stopped in clock tree synthesis.
1,454 port-to-flop endpoints, mostly the 256-bit R, W and line store buses, failed hold by up to
118 ps, and hold repair stopped at its buffer limit after 1,946 buffers. The clock reference was
added to the SDC for this reason. With it, the second layout found no hold violation in clock
tree synthesis and passed. Its worst setup path is the ``i_axi_rid`` to ``o_axi_rready`` path
that fails in the full-size synthesis. Alone, after sizing and with a smaller load, it meets
timing with 80 ps to spare.

Netlist checks
==============

``make netlist-check`` synthesizes the 256-set slice with the flow's ``synth`` target and the
same configuration, with one difference: ``SYNTH_HIERARCHICAL=1`` keeps the unit boundaries. The
testbench drives its reference model from the commit record and checks the free tracker and
write-back entry lists, which in the RTL are nets of ``awl_top``. Flat synthesis leaves those
nets without names, while the hierarchical netlist still has them as the ports ``o_commit`` of
``u_tagpipe`` and ``o_trk_free`` and ``o_wb_free`` of ``u_mshr``. The testbench reads them there
when ``AWL_NETLIST`` is defined. The tag rows of a netlist are spread over macro tiles, so the
quiescent check of the tag rows against the model is skipped in that build, and the other
quiescent checks still run. ``dv/netlist/run.sh`` then runs two checks:

- ``smoke_paths`` with seed 1 in Verilator, on the netlist with the platform's RVT cell models,
  ``empty.v`` and the macro models of ``syn/ram``. Verilator ignores the specify blocks of the
  cell models, so this is a zero-delay, two-state check of the function.
- A start from X in Icarus (``dv/netlist/awl_netlist_xcheck.sv``). Every flop and RAM word
  starts unknown, every input is idle and known, and reset is held for 8 cycles. For 200 cycles
  after reset, past the 64-cycle tag walk and the credit returns, every valid and ready, the
  three credit returns, the AXI valids and readies, ``PREADY``, ``PSLVERR`` and the interrupt
  must be 0 or 1.

The target runs outside CI because the synthesis alone takes one to three hours on a shared
machine and the netlist build is several times the RTL build.

On the 256-set netlist of the current RTL (550,350 cells), the start from X passed: all 19
control outputs were 0 or 1 in each of the 200 cycles. Icarus took 270 s and 5.7 GB to compile
the netlist and 470 s to run. The Verilator build and ``smoke_paths`` have not been run on it.
The testbench with ``AWL_NETLIST`` passes Verilator's lint on the RTL at 256 sets, where the
same unit ports exist.

Not run
=======

- Timing of the 256-set slice as a whole.
- Layout of ``awl_data``, ``awl_ingress`` and ``awl_mshr``, which are past 60,000 cells, of
  ``awl_tagpipe``, which is under it since its row storage was cut, and of any sub-module.
- Clock tree, hold repair and routing of the full-size slice. Its hold figure is before clock
  tree synthesis.
- ``smoke_paths`` on the netlist, and so ``make netlist-check`` to its end.
