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
     - ``build/gate``, and ``build/syn-gate`` for the synthesis of
       ``GATE_STAGE=synth``
     - ``syn/gate.sh``

Every run of ``make synth``, ``make pnr`` and ``make cells`` removes the work
area of its design first and writes a stamp into it (``syn/stamp.sh``). The
stamp gives the commit, the uncommitted input files, a digest of the files of
the block's file list, the headers, ``rtl/gzws_params.mk``, the flow
configuration, the constraints and the RAM wrapper, and the top parameters.
It ends in ``flow complete`` only when every flow step passed and no input
changed during the run, and only then are the reports read, so a target fails
when a flow step fails. ``make gate`` takes a netlist only when its stamp ends
in ``flow complete`` and matches the current tree.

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
with the lane count, and detailed routing time grows with the cell count
(`Routing`_).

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
     - 397,440
     - 142,771 µm²
     - 260
     - +823.1 ps
     - current (commit 5ca344d)
   * - C
     - 604,965
     - 166,678 µm²
     - 260
     - +902.5 ps
     - current (commit 5ca344d)

The build R run took 19 minutes and the build C run 77 minutes, one after the
other on a machine shared with other runs. Before placement, build R has setup
slack of +1483.2 ps and build C of +1484.5 ps at the fast corner, and both
have hold slack of +7.2 ps (slow corner) and +2.3 ps (fast corner). In the build R run the worst setup path runs from a
collector's bank-request register through the bank arbitration to the pins of
a register-bank macro.

Whole-top layout
----------------

.. list-table:: Whole top of build R at the layout sizes (``make pnr`` on commit 622568b, whose issue-stage RTL and flow files are the current ones)
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - result of ``syn/check_reports.sh pnr``
     - passed
     -
   * - cells and macros after synthesis
     - 57,921, 11
     -
   * - cells and area after layout, fill cells left out
     - 60,911, 12,229.7 µm²
     -
   * - worst setup and hold slack after global route
     - +489.7 ps, +9.2 ps
     -
   * - routed nets and router DRC violations after detailed routing
     - 60,888 of 60,888, 0
     -
   * - worst setup and hold slack after detailed routing
     - +542.2 ps, +30.4 ps
     - +1560.2 ps, +24.8 ps
   * - run time of the flow steps, global route and detailed route, 8 threads
     - 94 min, 11 min, 47 min
     -
   * - peak memory of the detailed router
     - 20.6 GB
     -

The run times are those of the steps alone, on a machine shared with a CI run
during placement. The detailed router's iterations ended with 16,213, 1,957,
1,438, 33, 4, 4 and 0 violations.

.. list-table:: Whole top of build C at the layout sizes (``make pnr BUILD=c`` on commit 7e83339, whose issue-stage RTL and flow files are the current ones)
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - result of ``syn/check_reports.sh pnr``
     - passed
     -
   * - cells and macros after synthesis
     - 59,107, 11
     -
   * - cells and area after layout, fill cells left out
     - 61,869, 12,401.1 µm²
     -
   * - routed nets and router DRC violations after detailed routing
     - 61,824 of 61,824, 0
     -
   * - worst setup and hold slack after detailed routing
     - +557.3 ps, +17.6 ps
     - +1510.4 ps, +26.5 ps
   * - run time of the flow steps, global route and detailed route, 8 threads
     - 54 min, 5 min, 33 min
     -
   * - peak memory of the detailed router
     - 20.6 GB
     -

The detailed router's iterations ended with 17,426, 2,418, 1,748, 45, 10, 9, 9
and 0 violations.

Gate-level check
~~~~~~~~~~~~~~~~

``make gate`` checks the final netlist of the last ``make pnr``, with its
clock tree, repair buffers and tie cells, and fails when there is none or when
its stamp does not match the current tree. With ``GATE_STAGE=synth`` it checks
the synthesized netlist of the layout build instead, which it synthesizes again
in ``build/syn-gate`` whenever the stamp there does not match. It runs a top-level kernel on the
netlist in Verilator (``random_sixteen``, seed 1, set by ``GATE_KERNEL`` and
``GATE_SEED``), then starts the netlist from X in Icarus and checks that every
valid and ready output, ``irq``, ``apb_pready`` and ``apb_pslverr`` is known
after reset. Verilator runs the netlist on ``syn/gzws_gate_cells.v``,
nonblocking models of the two flop cells that the netlist uses, because
Verilator evaluates the library's flop tables as blocking updates in one
block, and a flop could then take the value that its upstream flop loads at
the same edge. Icarus keeps the library's own cell models.

.. list-table:: Gate-level check
   :header-rows: 1

   * - Netlist
     - Kernel ``random_sixteen``, seed 1
     - Control outputs known after reset in Icarus
   * - final netlist of the build R layout (commit 622568b), ``make gate``
     - passed at cycle 24,219, 3,617 memory words compared
     - 25 cycles after reset
   * - final netlist of the build C layout (commit 7e83339),
       ``make gate BUILD=c``
     - passed at cycle 24,168, 3,617 memory words compared
     - 25 cycles after reset
   * - synthesized netlist of build R at the layout sizes, current RTL
       (57,921 cells), ``make gate GATE_STAGE=synth``
     - passed at cycle 24,219, 3,617 memory words compared
     - 25 cycles after reset
   * - synthesized netlist of build C at the layout sizes, current RTL
       (59,107 cells), ``make gate GATE_STAGE=synth BUILD=c``
     - passed at cycle 24,168, 3,617 memory words compared
     - 25 cycles after reset

The final netlists are not kept with the repository. The checks of the
synthesized netlists took 595 s (build R) and 870 s (build C), each with its
synthesis, the build and both runs, on a machine shared with a layout run.

Cells by unit
-------------

``make cells`` counts cells (macros left out), area (macros included) and
flops per unit of build R at the layout sizes, here on the RTL of commit
7a4ba12, before the credit check of fetched instructions changed the
instruction buffer. Kept hierarchy stops optimization across module
boundaries, so the total is 62,361 cells against 58,028 standard cells
(58,039 cells with the 11 macros) in the flat synthesis of the same RTL.

.. csv-table:: Layout build with every module kept (``make cells``)
   :header-rows: 1

   Unit, Cells, Area, Flops, Macros, Largest state
   ``gzws_reconv``, "11,756", "2,572.9 µm²", "1,522", 3, "per-warp branch records, taken and exited masks, stack-read picks"
   ``gzws_dispatch``, "11,318", "1,727.1 µm²", "2,272", 0, "four unit queues of two full payloads (9,888 cells, 2,272 flops)"
   ``gzws_writeback``, "11,287", "1,573.3 µm²", "1,956", 0, "write skids, write slots per bank, retirement queues of 16 per port"
   ``gzws_operand``, "6,300", "3,513.7 µm²", 721, 8, two collectors of three operands
   ``gzws_ibuf``, "6,248", 943.7 µm², "1,358", 0, two 160-bit decoded entries per warp
   ``gzws_scoreboard``, "5,782", 701.2 µm², 456, 0, "pending counts, 4 warps x 16 registers"
   ``gzws_scheduler``, "4,037", 471.3 µm², 320, 0, issue register
   ``gzws_former``, "3,667", 537.5 µm², 765, 0, four-entry issue queue
   ``gzws_launch``, "1,093", 158.4 µm², 218, 0, ""
   ``gzws_csr``, 873, 124.3 µm², 146, 0, ""
   all units, "62,361", "12,323.6 µm²", "9,734", 11, ""

The operand words are held several times over on their way through the
block. A read word sits in its collector (351 flops each, 192 of them operand
words) and then in one of two entries of its unit's dispatch queue. Every
unit, MUL and SFU included, has its own two-entry queue of the full payload
(568 flops each). A written word passes a two-entry skid per unit port (178
flops each) and a slot queue per bank (331 flops each) before its bank. These
structures grow with the lane count, and the retirement queues stay at 16
entries per port at every size.

Units laid out alone
--------------------

``make pnr PNR_UNITS=units`` lays out each unit alone at the layout sizes. It
has not been run on the current RTL.

Routing
-------

The figures below are of the whole-top layout of build R (``make pnr``, RTL
of commit 2b476a3).

Global routing puts almost all of the wire on the two lowest routing layers,
which are also the layers of standard-cell pin access. M2 and M3 are 38 % and
33 % used, M4 13 % and M5 to M7 at most 5 %, with no overflow on any layer and
418,320 µm of wire.

Detailed routing took 110 minutes and 9.7 processor hours on 8 threads, pin
access included. The iterations ended with 13,549, 2,381, 1,701, 53, 4 and 0
violations.

The register-bank macros block M1 to M4 over their whole area, so every pin
(75 signal pins on M4 at 0.528 µm pitch) is reached by an M4 stub in its
channel and a via to M5. Pin access found an access point for every macro pin
(450 planar points, none missing) and for every one of the 205,482
standard-cell pins.

Load-store unit
---------------

``make synth BUILDS=lsu`` synthesizes ``gzws_lsu`` alone at its default sizes
(64 sets of 4 ways, 32 MSHRs of 8 targets, 64 slots, a request queue of 4) with
the same configuration and constraints as the issue stage. The 16 column RAMs
of the data array (256 x 32 each) map to ``fakeram7_256x32``. The tags, the
MSHR target lists and the gather slots are flops by design, and the flow's
memory limit is raised to 8 kbit for this build so that it takes the tag and
target arrays.

.. list-table:: Load-store unit at its default sizes (``make synth BUILDS=lsu``)
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - worst setup slack before placement, 2.5 ns clock
     - +1108.3 ps
     - +1666.8 ps
   * - worst hold slack before placement
     - +7.2 ps
     - +16.8 ps
   * - cells, macros and area
     - 339,944 cells, 16 macros, 55,403 µm²
     -

The figures are of the RTL of commit b3f6c6e, synthesized in 38 minutes on a
machine shared with simulation runs. The MSHR file has since gained one flop
per entry, which marks a read taken by the memory side, and that RTL has not
been synthesized. The worst setup path runs
from the fill unit's MSHR index through the MSHR file's target count and the
fill's serve decision, which selects the data request, to the address pins of a
data-array macro.

``make cells BUILD=lsu`` synthesizes the unit with every module kept (RTL of
commit a4eae60). Kept hierarchy stops optimization across module boundaries,
so its total is above the flat figure.

.. csv-table:: Load-store unit with every module kept (``make cells BUILD=lsu``)
   :header: "Unit", "Cells", "Area (µm²)", "Flops", "Macros"

   "u_addr", "16,907", "2,574.2", "3,346", "0"
   "u_coalesce", "17,466", "2,081.1", "1,236", "0"
   "u_tags", "53,401", "7,521.2", "10,040", "0"
   "u_mshr", "38,394", "5,152.3", "6,758", "0"
   "u_fill", "2,561", "375.0", "556", "0"
   "u_data", "4,274", "6,101.5", "536", "16"
   "u_gather", "202,711", "32,339.3", "42,692", "0"
   "u_memq", "11,956", "1,678.6", "2,255", "0"
   "u_csr", "2,962", "439.1", "496", "0"
   "total", "350,632", "58,262.4", "67,915", "16"

The gather unit is more than half of the cells, because each of its 64 slots
keeps 16 data words, 16 word offsets and its record fields in flops, and every
lane of every slot has a write enable from S and a read path into R. The plan
allows one-read one-write arrays for the data words, and that alternative has
not been synthesized. The unit has not been laid out.
