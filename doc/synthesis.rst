=========================
Synthesis and layout note
=========================

The slice is built for ASAP7 at 480 MHz (2,083 ps) with the stock OpenROAD flow, from one flow
configuration (``syn/config.mk``) and one SDC (``syn/constraint.sdc``). ``make synth``
synthesizes and times the full 2 MiB slice. ``make pnr`` lays out the 256 KiB build
(``SETS = 256``) unit by unit, because the whole slice at 256 sets is 542,478 cells, far past
the specification's limit of 40,000 cells for a whole-block layout.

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
     - module taken as the top, the slice or one unit (``awl_cfg``, ``awl_data``, ...)
   * - ``AWL_SETS``
     - 2048
     - ``SETS`` of the top, 256 for ``make pnr``

``SETS`` is passed to every top that has it. ``awl_axi`` and ``awl_stash`` do not depend on the
set count and take no parameter. The other parameters keep their defaults, which are the values
the slice passes to its units, so a unit laid out alone is the unit of the slice.

After synthesis, ``make synth`` runs ``scripts/synth_timing.tcl`` on the netlist with an ideal
clock and ``scripts/synth_report.sh`` writes ``summary.txt``. The report fails if any port or
endpoint is unconstrained or if a figure is missing from the log. Gates lose their instance path
in technology mapping, so only the worst path, the failing endpoints, flops and macros are
grouped by unit.

``make pnr`` takes the eight units in turn (``make pnr-awl_cfg`` takes one). A unit that is over
40,000 cells after synthesis is refused before placement, so ``make pnr`` fails while any unit
is over. A unit under the limit goes through the flow's ``finish`` target, and then
``syn/pnr_report.tcl`` loads the final database with the extracted parasitics and fails the
unit unless:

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
hold repair. All three read an earlier SDC in which the period variable had another name, so ABC
mapped without a delay target. The second netlist timed with the current SDC gives the same
slack, hold and endpoint figures. The third run has not been repeated with the current SDC.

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
waits, which the specification does not allow. In the third run that path has +58 ps, the worst
of the slice, and ``awl_ingress`` has the worst path inside a unit (+90 ps, ``i_rst_n`` to its
credit counters).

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
     - not run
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

The 256-set slice is past the 40,000-cell limit, so ``make pnr`` takes the units one at a time
at the 256-set parameters. Four units are under the limit. The other four are over it because
of state held in flops:

- ``awl_data`` keeps the 16 fill buffers and the 16-line write-back line store in flops
  (``awl_data_fill`` 67,476 cells and ``awl_data_store`` 58,013 cells at 256 sets), beside four
  bank response FIFOs and the tiling logic of the RAM wrapper.
- ``awl_ingress`` keeps the line data of the WB and ST classes in flops, 25,607 cells for each
  class buffer.
- ``awl_mshr`` keeps 64 trackers with their reader lists in flops (``awl_mshr_trk`` 72,748 cells).
- ``awl_tagpipe`` holds whole 16-way tag rows in flops at every stage, in the forwarding window
  and in the four row write buffers (about 10,000 cells each).

The line buffers are wide, written a line at a time and read a beat at a time, so they are the
first candidates for RAM. Until the four units shrink, they are not laid out.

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
   * - ``awl_cfg``
     - 6,903
     - 0
     - 0
     - 162 / 108
     - 316 / 42
     - passed
   * - ``awl_axi``
     - 9,123
     - 0
     - 0
     - 80 / 61
     - 296 / 42
     - passed
   * - ``awl_stash``
     - 
     - 
     - 
     - 
     - 
     - not run
   * - ``awl_part``
     - 
     - 
     - 
     - 
     - 
     - not run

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

Not run
=======

- Timing of the 256-set slice as a whole.
- Layout of ``awl_stash`` and ``awl_part``, which are under the limit.
- Layout of ``awl_data``, ``awl_ingress``, ``awl_mshr`` and ``awl_tagpipe``, which are over it.
- Clock tree, hold repair and routing of the full-size slice. Its hold figure is before clock
  tree synthesis.
- Simulation of a synthesized netlist.
