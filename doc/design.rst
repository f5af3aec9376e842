Microarchitecture
=================

The block is a seven-stage issue pipeline around a banked register file. A
scheduler picks one warp instruction per cycle, a sub-warp former splits it
into sub-warps of ``NUM_LANES`` threads, operand collectors gather three source
operands per lane, and a dispatch stage hands complete sub-warps to the four
execution-unit ports. Writebacks return through an arbiter that shares the
register banks with the collectors. A reconvergence unit keeps a stack per warp
and steers the fetch model.

.. code-block:: text

    fetch model                                            unit models
        | instr                                       dispatch x4 ^
        v                                                         |
     [ibuf]--heads-->[scheduler]--S1-->[former]--C0-->[operand]-->[dispatch]
        ^                |  ^             |             |   ^
        | commands       |  | credits     | WAR list    |   | bank writes
        |                v  |             v             v   |
     [reconv]<--------[scoreboard]<--------------------[writeback]<-- records x4
        ^  stack RAM           ^ releases                   ^
        |                      |                            |
     [launch]------------------+------ register beats ------+

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0 pick
     - registered per-warp eligibility, live check of unit credits and former
       queue space, round-robin pick, charge of credits and a queue entry,
       buffer pop
   * - S1 issue
     - scoreboard set, branch and CTRL handling, former queue write
   * - S2 form
     - one sub-warp per cycle into the former's output register
   * - C0 allocate
     - sub-warp written into a free collector, its reads arbitrated in the same
       cycle and presented to the banks at the end of it
   * - C1 read and dispatch
     - granted reads return, a collector whose last words return is complete
       and can move into the unit's dispatch queue with those words taken from
       the bank outputs, and the collector can be refilled in the same cycle
   * - W0 writeback
     - bank write arbitration, bank write, scoreboard release, credit return,
       branch merge

Eligibility is registered, so the scoreboard lookup never sits on the pick
path. A warp picked in cycle *t* is not picked in *t* + 1 or *t* + 2, which
covers the latency of that register. Shared resources (unit credits and former
queue space) change with every pick, so the scheduler holds these counters
itself and checks and charges them in the pick cycle.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``gzws_top``
     - wiring only
   * - ``gzws_pkg``
     - parameters, enums, records, register-bank mapping
   * - ``gzws_launch``
     - launch port, slot reservation per workgroup, initial register writes, warp start
   * - ``gzws_ibuf``
     - two decoded entries per warp, fetch credits and commands, flush
   * - ``gzws_scheduler``
     - eligibility, round-robin pick, unit credits, former queue space, credit reservation
   * - ``gzws_scoreboard``
     - pending-write counts, long-latency flags, WAR check, outstanding sub-warps per warp
   * - ``gzws_reconv``
     - per-warp stack, branch resolution, exit, barrier, traps, completion
   * - ``gzws_former``
     - former queue and sub-warp formation
   * - ``gzws_operand``
     - collectors, bank arbiter and register file
   * - ``gzws_dispatch``
     - per-unit dispatch queues, age order, LSU order per warp
   * - ``gzws_writeback``
     - record skids, bank write arbitration, releases, branch records
   * - ``gzws_csr``
     - APB registers
   * - ``gzws_ram_1rw``, ``gzws_rr_arbiter``, ``gzws_fifo``
     - common blocks

Assertions sit in bound checker modules (``gzws_<unit>_checker`` in
``dv/checkers``).

Register file
-------------

Register *g* of thread row *r* of warp *w* is held in lane *t* mod
``NUM_LANES``, bank (*g* + *w* + *r*) mod ``NUM_BANKS``, at address {*w*, *r*,
*g* / ``NUM_BANKS``}. Successive rows of one register fall in successive
banks, and so do successive registers of one row, so a two-source instruction
usually reads two different banks. Every bank is a single-port RAM with a
one-cycle read. With the shipped sizes there are 64 banks of 1024 x 32 bits.

Each bank does one access per cycle. A read that has waited ``READ_WAIT_MAX``
cycles goes first, then a write, then the oldest read. The write priority keeps
the writeback ports draining, and the wait bound keeps a read from starving
behind a stream of writes. In variant R every lane of a sub-warp reads the same
bank, so one arbiter per bank serves all lanes.

The bank arbiter sees every pending read of every collector and the reads of
the sub-warp being allocated, which are the youngest. Age comes from a matrix
updated at allocation. Each bank picks its oldest urgent read, else its oldest
read, with a parallel mask over all candidates rather than a priority chain,
because the arriving sub-warp's bank computation and this choice feed the RAM
address in the same cycle. A write on the bank only withholds the grant and
never changes the choice. The urgent flags sent to the writeback unit come from
registered wait counts only, because the writeback unit chooses its writes
from them in the same cycle. A read of an offered sub-warp that the former
cannot yet hand over may still be performed, and its data is dropped, which
keeps the dispatch take off the RAM enable.

In variant C the rows differ by lane, so arbitration is per lane and per bank
and an operand completes lane by lane. A writeback record is still accepted
only when every valid lane wins its bank in the same cycle. With packed
sub-warps whose lanes carry different rows, one urgent read in any lane then
refuses the whole record, and a launch register write, which takes only banks
that no record wants, can wait for a long time. Per-lane write queues, with the
scoreboard count released after the record's last lane, remove both effects
and are not built yet.

Collectors and dispatch
-----------------------

A collector holds one sub-warp with three operand slots of ``NUM_LANES`` words
and an arrived bit per source and lane. Lanes and sources that are not valid
are marked arrived at allocation, and a source that names the register of an
earlier source shares that source's read. A granted read returns in the next
cycle. Its words are registered into the collector and are also forwarded from
the bank outputs to dispatch in that cycle.

The grants are registered in the collector, so the words returning in a cycle
are known at its start. A collector is complete when every lane of every source
has arrived or is returning, and the take decision does not wait on RAM data.
The operand sent to dispatch is the registered word when it has arrived and the
bank output otherwise. A sub-warp whose reads all win in the allocation cycle
is therefore complete one cycle after it is written into the collector.

A collector taken by dispatch can be refilled in the same cycle. When its last
words return in that cycle, the allocation wins: the new sub-warp's fields and
arrived bits are written, and the returning words go out with the old
sub-warp only.

Dispatch keeps a queue of two entries per unit. Each cycle, per unit, the
oldest complete collector moves into the queue when the queue is not full by
its registered count. For the LSU, only the oldest LSU collector of each warp
may go, complete or not, so memory order within a warp is program order. The
choice uses registered collector state only, and the payload is the only part
muxed from the bank outputs.

Hazards
-------

A pending-write count per warp and register is set to *k* at issue and counts
down once per record. An instruction issues only when its sources and
destination have no pending write and its destination is not an unread source
of an earlier instruction of the same warp still in the former or a collector.
These three checks make every bank read see exactly the writes that precede it
in program order, whatever order the bank arbiter chooses.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - clock
     - 2.5 ns at the slow corner, about two 32-bit adds of logic per stage
   * - issue
     - one instruction per cycle, one sub-warp per cycle from the former
   * - collector occupancy
     - one cycle without conflicts, with forwarded read data and same-cycle
       refill, plus one per lost arbitration
   * - unit credit loop
     - about *k* + 8 + *L* cycles for unit latency *L*, covered by 32 credits up to *L* = 20
   * - bank traffic at one sub-warp per cycle
     - two reads and one write on four banks per lane
