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
   * - W0 take
     - record taken into the write slots of its banks, branch merge
   * - W1 write
     - slot writes into banks that have no urgent read
   * - W2 retire
     - oldest complete record of each port retired, scoreboard release,
       credit return

Eligibility is registered, so the scoreboard lookup never sits on the pick
path. A warp picked in cycle *t* is not picked in *t* + 1 or *t* + 2, which
covers the latency of that register. Shared resources (unit credits and former
queue space) change with every pick, so the scheduler holds these counters
itself and checks and charges them in the pick cycle. The pick rules are given
under `Scheduler`_.

Fetch credits
-------------

Each warp has two buffer entries and the fetch model two credits for them. A
credit normally goes back in the cycle after its entry is popped. While a
branch, JMP or EXIT of the warp is in the buffer, or has been popped and not
yet resolved, the credit of a popped entry is held in a per-warp count instead.
An instruction fetched with it would lie past the control flow, and a taken
branch would flush it, so the fetch slot it used would be lost. The fetch port
carries one instruction per cycle over all warps, so one-sub-warp instructions
need every slot. A BAR holds nothing, because the barrier release sends no
command and nothing fetched past the BAR is flushed.

A popped branch, JMP or EXIT counts as unresolved from the cycle after its pop
until the reconvergence unit's ready flag for the warp is seen high, and the
flag is ignored in the cycle after the pop, because the reconvergence unit sees
the instruction only then. The ready flag is high while the warp runs with its
branch resolved, no pop, fetch command or barrier pending and a non-empty
active mask. It does not depend on the buffer. Scheduler eligibility, which also
needs a valid head, would never rise for a warp whose credits are all held.

Held credits of a warp are returned only while the hold condition is false,
that is when no branch, JMP or EXIT of the warp is in the buffer or unresolved.
They take the credit port ahead of the pop of that cycle, one credit per cycle,
chosen round-robin among warps. The credit of the pop is then added to its own
warp's count and goes back through the same round-robin. The port therefore
presents a credit in every cycle that owes one, and a warp whose hold condition
stays false gets a held credit back within NUM_WARPS cycles, so both of its
credits are back within 2 x NUM_WARPS cycles. A command for the warp (REDIRECT,
STOP or START) clears the count, because it gives the fetch model two new
credits. The count is cleared in the cycle the command is requested, one cycle
before it is presented, and no held credit is returned in that cycle. The ready
flag rises no earlier than the cycle the command is presented, when the count
is already zero, so no held credit of the old stream is presented after the
command and the credits of a warp never exceed two. A held credit
therefore delays only the instructions after control flow that goes on without
a command, such as a branch that is not taken.

Only control flow already in the buffer is seen. A branch still in flight from
the fetch model, or arriving in the cycle of a pop, does not hold that pop's
credit, so the fetch model can spend it past the branch. Because the branch
and the instruction after it fill both entries, at most one fetch is flushed
per taken branch or JMP. On a loop of 30 one-sub-warp instructions that caps
the issue rate at 30/31 (0.968), against 30/32 with no held credits.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``gzws_top``
     - wiring only
   * - ``gzws_pkg``
     - fixed sizes and types, enums, the parameter sets of builds R and C
   * - ``gzws_launch``
     - launch port, slot reservation per workgroup, initial register writes, warp start
   * - ``gzws_ibuf``
     - two decoded entries per warp, fetch credits and commands, flush
   * - ``gzws_scheduler``
     - eligibility, two-level round-robin pick, fetch groups, unit credits,
       former queue space, credit reservation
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
     - record skids, acceptance, retirement order per port, releases, branch records
   * - ``gzws_write_slots``
     - write slots per bank, bank write ports, launch register writes
   * - ``gzws_csr``
     - APB registers
   * - ``gzws_ram_1rw``, ``gzws_rr_arbiter``, ``gzws_fifo``
     - common blocks

Assertions sit in bound checker modules (``gzws_<unit>_checker`` in
``dv/checkers``).

Parameters
----------

The sizes and the variant are parameters of ``gzws_top``, listed in
:doc:`interface`, and the top passes each unit the ones it uses, by name. A
unit parameter has no default, so an instance that leaves one out fails to
elaborate instead of taking the values of another build. For the same reason the
layout flow gives a unit laid out alone every parameter of its build.

The records whose widths follow the sizes are declared once, in
``rtl/gzws_types.svh``, as local type parameters together with the widths they
need. A module that takes ``NUM_WARPS``, ``WARP_WIDTH``, ``NUM_LANES`` and
``NUM_REGS`` includes the header as the last entry of its parameter list, so
its ports can use the records. Units and their checkers get the records in this
way, and so does a testbench or formal harness that takes the sizes as
parameters. Two modules of one configuration therefore
hold equal but distinct types, and because every record is packed their ports
connect bit for bit. A width that a checker needs beyond the header (such as the
scoreboard's ``OUTSTANDING_W``) is passed in its bind.

Two other forms were built on a small unit with its bound checker and run
through Verilator 5.052 (lint and ``--binary``), slang and Yosys
(``read_slang``), and were not taken:

* Records derived once in the top and passed down as type parameters. slang
  rejects a type parameter given in a ``bind`` when the type cannot also be
  named in the scope of the ``bind`` statement, so a bound checker cannot take
  the records of its unit, and the formal runs read the checkers through
  ``read_slang``. Verilator accepts it.
* Records declared in a parameterized class of ``gzws_pkg`` and named through
  a specialization. All three tools take the types in ports, but Verilator
  stops with an internal error when a width is taken from such a type in a
  constant expression (``$bits`` of a record as a payload width, or a width
  declared in the class).

The bank sizes ``BANK_W``, ``BANK_DEPTH`` and ``BANK_ADDR_W`` are derived
once, in ``rtl/gzws_bank_sizes.svh``. A module that takes ``NUM_BANKS`` with
the other sizes includes it in its parameter list, ahead of
``rtl/gzws_types.svh`` where it has both, because its ports need the widths.
The register bank mapping of the register file section is declared once as
well, one function per header, and a module includes in its body only the
functions it calls: ``bank_of`` from ``rtl/gzws_bank_of.svh`` and
``bank_address`` from ``rtl/gzws_bank_address.svh``. A function that a module
included but never called would leave lines in that module that no test can
reach. A package function with size arguments was not taken, because its
result width could not follow the sizes and every call would need casts.

Every unit and the top take their parameters in this form. ``gzws_pkg``
declares no size that follows the configuration, only the fixed sizes and
types, the encodings and the parameter sets ``BUILD_R`` and ``BUILD_C``.

Scheduler
---------

The scheduler (``gzws_scheduler``) picks at most one warp per cycle in S0. A
warp requests when its registered eligibility is set, its buffer head is
valid and, for a unit instruction, its unit has at least *k* free credits and
is not reserved for another warp. A CTRL head needs neither credits nor a
former-queue entry, because it retires at S1.

Warps are split into fetch groups of ``GROUP_SIZE`` consecutive indices, the
last group holding the remainder, and one group is active. The pick has two
levels, each a round-robin with its own pointer:

1. The priority set holds the members of the active group, every warp that
   holds a unit reservation and every overdue warp. When any warp of the set
   requests, the pick is round-robin over the set's requests.
2. In a cycle where the set has no request, the pick is round-robin over all
   requests.

A pointer moves to the position just above the picked warp, and only on a
pick at its own level. With one shared pointer and a group of one warp, every
priority pick would pull the pointer back behind the active warp, and the
picks outside the group would serve only the few warps after it. The two
pickers work in parallel on the same requests, the second on those outside
the set, and the grant-valid of the first selects the result. Between the
eligibility register and the pointers there are only the credit compares, the
set mask and the two pickers. In build R the single group holds every warp,
so the second level never picks.

A warp is overdue once it has been eligible outside the active group for
``GROUP_WAIT_LIMIT`` cycles without a pick. The count holds while the warp is
inside the group or not eligible, and clears when the warp is picked, stops or
is relaunched, so the warp stays overdue until then. An overdue warp is served
in place by the priority round-robin and never moves the group, so no warp's
state can hold a group in place or keep another warp from its turn.

The active group moves when every live member is blocked on a long-latency
result (its head waits on a register that a load will write), waits at a
barrier, or has stopped. A warp counts as stopped from the cycle its last
thread exits or it traps until it completes (``reconv_sched_stopped``), so a
trapped warp draining slow loads does not hold the group. The group then moves to the next
group, in index order and wrapping around, that has a live warp.

The former queue is checked for the round-robin winner only. When the winner
needs a queue entry and the queue is full, nothing is picked in that cycle,
neither pointer moves and the winner is held. A held warp is picked first as
soon as it requests again, at the level that picked it, even when another
warp has meanwhile joined the priority set or come earlier in the order. The
hold ends at the next pick of any warp. A held warp that has lost its request,
for example to a lack of credits, lets the other warps be picked, and the next
winner that the full queue turns back takes over the hold.
Checking the queue for every warp instead let the picks of CTRL heads, which
need no entry, move the pointer in the cycles when the queue was full, and one
warp could then lose every freed entry to another.

The unit credits are checked for every requesting warp. A warp refused its
unit for ``CREDIT_WAIT_LIMIT`` cycles starves. Refused means short of credits,
or shut out by the reservation of another warp, so the warps waiting on a unit
take its reservation one after the other in the order they started to starve,
ties going to the lower warp index. The oldest starving warp of a unit with no
reservation reserves it, and while the reservation stands no other warp is
charged credits of that unit. The reservation is released when its holder is
picked, stops or is relaunched. A holder outside the active group is in the
priority set, because a member may wait on the reserved unit.

The issue slot is idle only when no warp requests or when the winner waits on
a full former queue. A warp that a reservation shuts out is not a request, so
the slot can idle while a holder gathers its credits.

.. list-table::
   :header-rows: 1

   * - Register
     - Content
   * - ``eligible_q``, ``picked_q``
     - eligibility per warp, and the warp picked in the previous cycle
   * - ``credits_q``
     - free credits per unit
   * - ``queue_count_q``
     - former-queue entries charged and not yet popped
   * - ``credit_wait_q``, ``starving_q``, ``starving_older_q``
     - cycles refused per warp, starving flag, and age order of every pair of
       starving warps
   * - ``reserve_valid_q``, ``reserve_warp_q``
     - reservation and holder per unit
   * - ``held_valid_q``, ``held_warp_q``, ``held_priority_q``
     - winner held for the former queue, and the level that picked it
   * - ``priority_mask_q`` of ``u_priority_arbiter`` and ``u_fallback_arbiter``
     - positions above the last pick at each level
   * - ``active_group_q``, ``active_members_q``
     - active group and its member mask
   * - ``group_wait_q``
     - cycles eligible outside the active group per warp, overdue at
       ``GROUP_WAIT_LIMIT``

Wait bound
~~~~~~~~~~

The wait bound stated in :doc:`interface` (section Performance) follows from
the rules above. Each cycle in which a ready warp waits falls into one of the
five phases below, and the phases come in this order, because a waiting warp
leaves neither the priority set nor starvation before it is picked. A ready
member of the active group keeps the group from stalling, an overdue warp stays
overdue, and a starving warp keeps its flag and, once it has it, its
reservation. *N* is ``NUM_WARPS``, *B* and *Q* are the environment bounds of
the statement, a pick round is *P* = (*N* + 1)(*Q* + 1) cycles and
a reservation *T* = ``ROWS`` *B* + *P* cycles.

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycles at most
   * - not yet eligible, after the warp's previous pick
     - 2
   * - eligible outside the priority set
     - ``GROUP_WAIT_LIMIT``
   * - in the set and not starving
     - ``CREDIT_WAIT_LIMIT`` + (``CREDIT_WAIT_LIMIT`` + 1) *P*
   * - starving, before it holds the reservation
     - (*N* - 1)(*T* + 3) + 2
   * - holding the reservation
     - *T*

A pick round is a run of cycles in which the warp requests in the priority
set. Before each pick the full former queue can turn the winner back for up
to *Q* cycles, so each pick costs at most *Q* + 1 cycles. A warp held from
before the round can be picked once and can leave the priority pointer
anywhere. Because any pick ends a hold, every later held pick serves a winner
that the full queue turned back under the same pointer while the waiting warp
was requesting, which is the warp the pointer would pick anyway. Each pick
after the first therefore moves the pointer towards the waiting warp, which
is picked after at most *N* - 1 others, and a round holds at most *N* + 1
picks.

In the set, each refused cycle counts towards ``CREDIT_WAIT_LIMIT``. The
pointer can pass the warp while it is refused, so every refusal can cost a
whole round, and the credit phase does not simply come before the pointer
phase.

A starving warp waits for every older starving warp of its unit, at most
*N* - 1 of them, since a warp that starts to starve later is younger. Each of
them holds the reservation for at most *T* cycles of its own wait, followed by
its pick cycle and by up to two cycles in which the released reservation is
still visible or no reservation stands.

A holder is the only warp that is charged credits of its unit, so its free
credits only grow. It needs *k* of them, at most ``ROWS``, which takes at most
``ROWS`` returns or ``ROWS`` *B* cycles, and from then on it requests in every
cycle and is picked within one round.

Reconvergence
-------------

The reconvergence unit (``gzws_reconv``) runs one controller per warp. Each
warp keeps the top of its stack in flops (rpc, active mask and depth), its
pending branch, the taken bits merged so far and its sub-warp count *k*, which
is recomputed whenever the active mask changes. The entries below the top
live in the shared stack RAM. The warps share four resources, each taken by
one warp per cycle: the stack RAM, the fetch command port, the trap port to
the CSR block and the warp-done port.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``gzws_reconv``
     - per-warp controllers, branch classification at issue, fetch commands
   * - ``gzws_reconv_stack``
     - stack RAM of ``NUM_WARPS`` x ``STACK_DEPTH`` words, one access per cycle
   * - ``gzws_reconv_merge``
     - branch records scattered to thread positions and registered
   * - ``gzws_reconv_report``
     - trap and completion records per warp, trap and warp-done ports
   * - ``gzws_reconv_barrier``
     - arrivals and completions per workgroup, barrier release
   * - ``gzws_subwarp_count``
     - sub-warp count of a mask (non-empty rows in variant R, fullest lane
       column in variant C)
   * - ``gzws_rr_pick``
     - round-robin pick over requesters with a registered output

Every shared resource is driven through ``gzws_rr_pick``. Its grant is
combinational and the granted payload is registered and presented in the next
cycle, so each of the four outputs comes from a flop. A trap or completion
request is cleared by its grant. A fetch command request is held
until the warp sees its own command at the output, and the warp stays out of
the scheduler's ready set until then, so its buffer has been flushed before
it issues again. A trapped warp requests its completion only after its trap
record has been granted, so the trap reaches the CSR block first.

A stack access takes three registered stages: the request in the pick, the
RAM access, and the read data. The entry read by a pop therefore reaches its
warp three cycles after the grant. A branch record is merged into its warp's
taken mask in the cycle after the writeback unit presents it.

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
and an operand completes lane by lane.

Writeback
---------

Each unit port has a two-entry skid with a registered ready. On the way into
the skid a record is decoded into the slot queues it needs, so acceptance later
compares flags only. Writes wait in write slots, ``WRITE_SLOT_DEPTH`` entries
per queue. In variant R all lanes of a record write one bank, so there is one
queue per bank and an entry holds the address, the lane mask and the data of
every lane. In variant C the lanes of a record can write different banks, so
there is one queue per lane and bank and an entry holds one word.

Four slots per queue and sixteen retirement entries per port are needed by
variant C with scattered masks, where every lane of a record writes a
different bank and one lane held by an urgent read keeps the records behind
it from retiring. With two slots and eight entries the scattered-mask issue
rate of build C measured 0.885 to 0.894 over five seeds, and with four and
sixteen it measured 0.901 to 0.911 (``perf_issue_scattered``).

.. list-table::
   :header-rows: 1

   * - Step
     - Rule
   * - take
     - a record is taken from its skid when its port has a free retirement
       entry and, for a write, every slot queue it needs has a free entry by
       the registered counts. Records of different units that need a common
       queue are taken one per cycle in a rotating unit order.
   * - write
     - each bank writes the head of its own queue unless an urgent read or an
       overdue launch write holds the bank, so a held write never delays
       writes to other banks
   * - retire
     - the oldest record of each port retires in the cycle after its last
       write, one per port and cycle, and only then releases its pending-write
       count, returns its unit credit and counts down its warp's outstanding
       sub-warps

Bank writes come from the registered slot heads, so the read grant of the bank
arbiter waits only on flops and on the urgent flags, never on the skids or the
acceptance logic. In variant R a slot head is held when any of its lanes has an
urgent read on the bank.

Each taken record gets an entry in its port's retirement queue
(``RETIRE_DEPTH``, 16 entries) holding the warp, the destination, the write flag and one pending bit per
slot queue column (one bit in variant R, one per lane in variant C). Every slot
entry carries the port and retirement index of its record, and its write clears
that bit. Without conflicts a record is written in the cycle after it is taken
and retires in the cycle after that. Two records of one port whose last writes
land in the same cycle, such as two sub-warps of one build C instruction, retire
in consecutive cycles, so a register count is never asked to drop by two in one
cycle. Branch records and records without a write take no slot but pass through
the same queue, so they retire in their port's order as well. The taken bits of
a branch record go to the reconvergence unit when the record is taken, one
branch record per cycle.

The scoreboard keeps a count per warp of records that the units still owe. It
is raised by *k* at issue and lowered when writeback takes a record. A record
for a warp that owes none is taken from its skid, dropped and reported as
``RECORD_IDLE_WARP``. The outstanding count cannot serve this check, because
after the last record is taken it stays nonzero until that record's writes are
done, and a repeated copy would pass.

A launch register beat writes one register of one row in every lane, all on
one bank. It bypasses the slots and is written lane by lane: a lane takes the
bank in a cycle in which it has no urgent read on it and its slot queue of that
bank is empty (in variant R the one queue of the bank, in variant C the lane's
own queue), and the beat is taken in the cycle its last lane is written. Once
the beat has waited ``LAUNCH_WAIT_LIMIT`` cycles it is overdue. Every remaining
lane without an urgent read is then written at once, and the slot writes of
the bank are held in the slot queues of those lanes for that cycle. A write of
the whole row in one cycle would wait in variant C for all sixteen lanes to have
an empty queue on the bank at the same time, which under steady writeback
happens in about one cycle in a hundred, so nearly every beat waited out the
limit and the launch of sixteen warps stretched over thousands of cycles.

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
down once per retired record, so it reaches zero only after every lane of the
instruction has been written. An instruction issues only when its sources and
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
   * - fetch
     - one instruction per cycle over all warps, so one-sub-warp instructions
       need every fetch slot, and no credit may be spent past unresolved
       control flow
   * - collector occupancy
     - one cycle without conflicts, with forwarded read data and same-cycle
       refill, plus one per lost arbitration
   * - unit credit loop
     - about *k* + 8 + *L* cycles for unit latency *L*, covered by 32 credits up to *L* = 20
   * - bank traffic at one sub-warp per cycle
     - two reads and one write on four banks per lane
