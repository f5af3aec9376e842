Physical design
===============

The block is synthesized and laid out with the stock OpenROAD flow scripts on
the ASAP7 platform. Every flow target takes the same configuration
(``syn/config.mk``) and constraints (``syn/constraint.sdc``), reads the design
through read_slang, and uses the register-bank and stack macros of the
platform. The shipped builds are synthesized and timed at full size. Both
variants are laid out at reduced sizes, whole or unit by unit, because a
full-size netlist of 400,000 to 600,000 cells is too large to route in a
practical time.

Flow targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Design
     - Work area
     - Checked by
   * - ``make synth``
     - builds R and C at full size, synthesis and timing before placement
     - ``build/syn``
     - ``syn/check_reports.sh synth``
   * - ``make pnr``
     - the whole top of build R (``BUILD`` selects another) at the
       layout sizes (`Layout sizes`_), through every flow step to ``finish``
     - ``build/pnr``
     - ``syn/check_reports.sh pnr``
   * - ``make pnr PNR_UNITS=units``
     - each of the ten units of the top alone at the same sizes, smallest
       first (``PNR_UNITS`` can also name single units)
     - ``build/pnr``
     - ``syn/check_reports.sh pnr``, for every unit
   * - ``make cells``
     - the layout build synthesized with every module kept, counted per module
       instance and per unit by ``syn/cells.awk``
     - ``build/syn-hier``
     - none (a report)
   * - ``make gate``
     - the final netlist of the last ``make pnr``, or the synthesized netlist
       of the layout build
     - ``build/gate``
     - ``syn/gate.sh``

``syn/check_reports.sh`` fails on a missing report or report line and on
negative setup slack at either corner. After layout it also fails on negative
hold slack, on router DRC violations (the last iteration in the routing log and
the entries of the DRC report) and on unrouted signal nets, which
``syn/pnr_report.tcl`` counts in the final database. Timing after layout uses
the extracted parasitics of the routed design.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - clock period
     - 2500 ps (400 MHz)
   * - input and output maximum delay
     - 500 ps, a fifth of the period
   * - input minimum delay
     - 50 ps
   * - output minimum delay
     - 0 ps
   * - corners
     - WC (slow) and BC (fast), the macro Liberty added at both
   * - hold slack margin
     - 10 ps
   * - core utilization and placement density
     - 50 % and 0.60
   * - macro halo
     - 2 µm by 2 µm

Port delays are referred to the clock pin of the first register-bank macro
rather than to the ``clk`` port, because the registers outside the block hang
from the same balanced clock tree. Referred to the port, every input would
carry the whole insertion delay of the tree (about 450 ps at the slow corner)
as a hold violation. Before clock-tree synthesis the reference pin has no
latency, so the delays are then those of the port.

A unit laid out alone stands for one part of the top, so its ports are
referred to a leaf of its own clock tree: the first register-bank macro of
``gzws_operand``, the first stack macro of ``gzws_reconv``, and the first
register that timing finds in every other unit. The registers of the
neighbouring units then launch and capture at the latency of the unit's own
leaves, as on the tree of the whole top. Paths between units are timed only
with the port budgets of the SDC (500 ps outside the unit at each end), not as
wired in the top.

Hold is repaired for the last time after global route, so the margin of 10 ps
covers the difference to the extracted parasitics of the routed design. The
dense floorplan keeps the banks next to their logic and the clock tree short.

Memories
--------

``syn/gzws_ram_1rw.sv`` replaces the behavioral ``rtl/gzws_ram_1rw.sv`` in
every flow target. It maps every array over 2048 bits to
``fakeram7_256x32`` macros, in slices of 256 words and columns of 32 bits, and
keeps smaller arrays in flops. The threshold is set below the 3072 bits of the
stack RAM of the layout build, so that it maps to macros as well.
``syn/fakeram7_256x32.sv`` models the macro for the gate-level check, because
the platform gives no simulation model.

.. list-table::
   :header-rows: 1

   * - Array
     - Full size
     - Layout sizes
   * - register bank
     - 1024 x 32 on four macros, 64 banks
     - 512 x 32 on two macros, 4 banks
   * - stack RAM
     - 256 x 128 on four macros
     - 32 x 96 on three macros, using 32 of their 256 words
   * - macros in all
     - 260
     - 11

Layout sizes
------------

``GZWS_PARAMS_layout`` in ``rtl/gzws_params.mk`` replaces the build's
parameters with 4 warps of 32 threads on 2 lanes, 2 banks per lane, 2
collectors, 16 registers per thread and a stack depth of 8. ``syn/config.mk``
passes every parameter of the top to ``read_slang`` (``VERILOG_TOP_PARAMS``),
because a unit laid out alone has no defaults.

Two lanes is below the product range of 8 to 32. It is used because the
datapath registers (collectors, dispatch queues, write skids and slots) grow
with the lane count. At 4 lanes the same build is 73,046 cells after synthesis
(commit 47b8b6d), against 57,694 at 2 lanes, and detailed routing time grows
with the cell count (`Routing`_).

Synthesis
---------

.. list-table:: Full-size synthesis (``make synth``)
   :header-rows: 1

   * - Build
     - Cells
     - Area
     - Macros
     - Worst setup slack, slow corner, before placement
     - RTL
   * - R
     - 398,767
     - 142,806 µm²
     - 260
     - +914.6 ps
     - commit 2b476a3
   * - C
     - 603,785
     - 166,432 µm²
     - 260
     - +943.0 ps
     - commit b2046d9

In build R the worst setup path runs from a collector's pending-read register
through the bank arbitration to the address pins of a register-bank macro. In
build C it ran from the scheduler's credit or reservation registers through
the credit check and the pick into the credit counters. Technology mapping takes about 35 minutes for build R and 85 for
build C on an idle machine. Build C has not been synthesized since commit
b2046d9, before the scheduler's two-level pick, the held fetch credits and the
lane-by-lane launch writes.

Whole-top layout
----------------

.. list-table:: Whole top of build R at the layout sizes (``make pnr``, RTL of commit 2b476a3)
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - result of ``syn/check_reports.sh pnr``
     - passed
     -
   * - cells, macros and area after synthesis
     - 58,039, 11
     -
   * - cells and area after layout, fill cells left out
     - 59,233, 12,183.4 µm²
     -
   * - worst setup and hold slack after global route, over both corners
     - +454.1 ps, +10.6 ps
     -
   * - routed nets and router DRC violations after detailed routing
     - 59,765 of 59,765, 0
     -
   * - worst setup and hold slack after detailed routing
     - +500.0 ps, +5.3 ps
     - +1531.8 ps, +26.1 ps
   * - run time in all, global route and detailed route, 8 threads
     - 3 h 39 min, 42 min, 110 min
     -
   * - peak memory of the detailed router
     - 20.4 GB
     -

The run went through global route, was stopped, and was started again from
the global-route database, which ``make pnr`` takes up as it stands. The times
are those of the steps alone, on a machine shared with simulation runs.

.. list-table:: Whole top of build C at the layout sizes (``make pnr BUILD=c``, RTL of commit b21c14f)
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - result of ``syn/check_reports.sh pnr``
     - passed
     -
   * - cells, macros and area after synthesis
     - 59,295, 11, 11,989.6 µm²
     -
   * - cells and area after layout, fill cells left out
     - 60,855, 12,421.9 µm²
     -
   * - worst setup slack after global route
     - +453.3 ps
     -
   * - routed nets and router DRC violations after detailed routing
     - 61,358 of 61,358, 0
     -
   * - worst setup and hold slack after detailed routing
     - +496.7 ps, +24.5 ps
     - +1514.2 ps, +31.2 ps
   * - run time of the steps from floorplan to the final report, global route and detailed route, 8 threads
     - 2 h 36 min, 24 min, 72 min
     -
   * - peak memory of the detailed router
     - 20.5 GB
     -

The detailed router's iterations ended with 17,025, 2,250, 1,753, 55, 2, 2 and
0 violations. The run was stopped once after placement and started again from
the placement database. At commit b21c14f the layout flow read build C's own
defines ahead of the layout sizes, and slang keeps the first definition of a
macro, so the package constants gave the top's operand read list the length of
8 collectors while every unit took its 2 collectors from the top parameters.
The list was then 24 entries long where the operand block drives and the
scoreboard reads 6. The later RTL sizes the list from the parameter.

Gate-level check
~~~~~~~~~~~~~~~~

``make gate`` checks the final netlist of the last ``make pnr``, with its clock
tree, repair buffers and tie cells, and fails when there is none. With
``GATE_STAGE=synth`` it checks the synthesized netlist of the layout build
instead, which it synthesizes again whenever the RTL, the file list, the
build parameters or the RAM wrapper change. It runs a top-level kernel on the netlist in
Verilator (``random_sixteen``, seed 1, set by ``GATE_KERNEL`` and
``GATE_SEED``), then starts the netlist from X in Icarus and checks that every
valid and ready output, ``irq``, ``apb_pready`` and ``apb_pslverr`` is known
after reset. Verilator runs the netlist on ``syn/gzws_gate_cells.v``,
nonblocking models of the two flop cells that the netlist uses, because
Verilator evaluates the library's flop tables as blocking updates in one
block, and a flop could then take the value that its upstream flop loads at
the same edge. Icarus keeps the library's own cell models.

On the final netlist of the layout of commit 2b476a3 the kernel passed (3,617
memory words compared), and in Icarus every control output was known 25
cycles after reset. On the final netlist of the build C layout of commit
b21c14f, checked by ``make gate BUILD=c`` of commit b56add8 with
``GATE_RESULTS`` set to that layout's results, the kernel passed at cycle
24,168 (3,617 memory words compared) and every control output was known 25
cycles after reset. The build and both runs took 3 min 48 s.

Cells by unit
-------------

``make cells`` counts cells (macros left out), area (macros included) and
flops per unit. Kept hierarchy stops optimization across module boundaries, so
the total is 61,728 cells against 57,694 flat.

.. csv-table:: Layout build with every module kept (``make cells``, RTL of commit e7a3923)
   :header-rows: 1

   Unit, Cells, Area, Flops, Macros, Largest state
   ``gzws_reconv``, "11,627", "2,566.8 µm²", "1,522", 3, "per-warp branch records, taken and exited masks, stack-read picks"
   ``gzws_dispatch``, "11,318", "1,727.1 µm²", "2,272", 0, "four unit queues of two full payloads (9,888 cells, 2,256 payload flops)"
   ``gzws_writeback``, "11,180", "1,563.7 µm²", "1,954", 0, "write skids, write slots per bank, retirement queues of 16 per port"
   ``gzws_operand``, "6,286", "3,513.2 µm²", 721, 8, two collectors of three operands
   ``gzws_ibuf``, "6,109", 953.5 µm², "1,338", 0, two 160-bit decoded entries per warp
   ``gzws_scoreboard``, "5,610", 699.2 µm², 456, 0, "pending counts, 4 warps x 16 registers"
   ``gzws_scheduler``, "3,965", 460.4 µm², 315, 0, issue register
   ``gzws_former``, "3,667", 537.5 µm², 765, 0, four-entry issue queue
   ``gzws_launch``, "1,093", 158.4 µm², 218, 0, ""
   ``gzws_csr``, 873, 124.3 µm², 146, 0, ""

The operand words are held several times over on their way through the
block. A read word sits in its collector (192 flops each) and then in one of
two entries of its unit's dispatch queue. Every unit, MUL and SFU included,
has its own two-entry queue of the full payload, so the dispatch queues hold
2,256 flops against 384 in the collectors. A written word passes a two-entry
skid per unit port (696 flops) and a four-entry slot queue per bank (648
flops) before its bank. These structures grow with the lane count, and the
retirement queues stay at 16 entries per port at every size.

Units laid out alone
--------------------

The units below were laid out with ``make pnr PNR_UNITS=UNIT NUM_CORES=3`` on
the RTL of commit e7a3923. The times are wall-clock times on a machine shared
with simulation runs. The other seven units have not been laid out alone.

.. csv-table::
   :header-rows: 1

   Unit, Cells, Nets routed, Router DRC violations, "Setup and hold slack, WC", "Setup and hold slack, BC", "Place, CTS, global route, detailed route", Result
   ``gzws_csr``, 982, "1,055 of 1,055", 0, "+1415.1 ps, +43.5 ps", "+1730.2 ps, +37.4 ps", "34 s, 11 s, 17 s, 177 s", passed
   ``gzws_launch``, "1,504", "1,609 of 1,609", 0, "+1377.6 ps, +45.5 ps", "+1715.2 ps, +37.1 ps", "51 s, 12 s, 35 s, 160 s", passed
   ``gzws_former``, "3,812", "3,908 of 3,908", 0, "+1254.4 ps, +56.4 ps", "+1663.1 ps, +39.2 ps", "67 s, 17 s, 84 s, 797 s", passed

Routing
-------

The figures below are of the whole-top layout (RTL of commit 2b476a3) and of
the three unit layouts above (RTL of commit e7a3923).

Global routing puts almost all of the wire on the two lowest routing layers,
which are also the layers of standard-cell pin access. In the whole top M2 and
M3 are 38 % and 33 % used, M4 13 % and M5 to M7 at most 5 %, with no overflow
on any layer and 418,320 µm of wire. In the units alone M2 and M3 are 18 % to
52 % used against at most 31 % on M4.

Detailed routing of the whole top took 110 minutes and 9.7 processor hours on
8 threads, pin access included. The iterations ended with 13,549, 2,381,
1,701, 53, 4 and 0 violations. In the units alone detailed routing took 0.13
to 0.22 s of processor time per cell (196 s for ``gzws_csr``, 856 s for
``gzws_former``).

In the layout of commit e7a3923 the register-bank macros are placed in three columns at one edge of the core
with 4 µm channels between them, and five of the eight face their pin edge
(75 signal pins on M4 at 0.528 µm pitch) to the back of the next column. The
macros block M1 to M4 over their whole area, so every pin is reached by an M4
stub in its channel and a via to M5. In the layout of commit 2b476a3 pin access found an access point for
every macro pin (450 planar points, none missing) and for every one of the
205,482 standard-cell pins.
