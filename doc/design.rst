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

An arriving instruction is written only while the warp's valid entries and
held credits, at the start of the cycle, are fewer than two, because neither a
held credit nor the credit of a pop in the same cycle has reached the fetch
model. Otherwise the instruction is dropped with ``FETCH_NO_ENTRY``. A credit
on the port in that cycle was already taken off both counts in the cycle
before, so the fetch model can spend it at once.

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
STOP or START) clears the count, because START and REDIRECT give the fetch
model two new credits and STOP ends the stream. The count is cleared, and the
entries flushed, in the cycle the reconvergence unit hands the command to the
buffer, which is always one cycle before it is presented, and no held credit is
returned in that cycle. A command still waiting inside the reconvergence unit
clears nothing. The ready flag rises no earlier than the cycle the command is
presented, when the count is already zero, so no held credit of the old stream
is presented after the command and the credits of a warp never exceed two. A
held credit therefore delays only the instructions after control flow that goes on without
a command, such as a branch that is not taken.

Only control flow already in the buffer is seen. A branch still in flight from
the fetch model, or arriving in the cycle of a pop, does not hold that pop's
credit, unless a held credit takes the port in that cycle, so the fetch model
can spend it past the branch. Because the branch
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

Load-store unit
---------------

The load-store unit is a pipeline of one line access per cycle around a
non-blocking write-through L1. Each accepted sub-warp takes a gather slot,
which holds its record until it returns. The coalescer splits the sub-warp into
line accesses, the tag stage decides the outcome of each access from tags and
way states held in flops, and the data array serves hits. Misses and stores
leave through one in-order request queue. A line read returns into the fill
register, and the fill unit installs the line and serves the accesses that
wait on it.

.. code-block:: text

    dispatch -> [A/B accept, slot, address] -> [C coalesce] -> [T buffer, T tags] -> [D data] -> [S select] -> [R return] -> writeback
                       ^ free slot                   |   | misses, stores     ^ fill first   ^
                       |                             |   v                    |              |
                  [gather slots] <-- stores, illegal  [request queue] -> mem   [fill register] <- mem response
                                                      [MSHR file]

.. list-table:: Stages of a load hit (cycle 0 is the dispatch handshake)
   :header-rows: 1

   * - Cycle
     - Stage
     - Unit
     - Work
   * - 0
     - accept
     - ``gzws_lsu_addr``
     - the sub-warp enters the two-entry input buffer
   * - 1
     - A/B
     - ``gzws_lsu_addr``
     - slot taken and written, *a* + *imm* per lane, address register loaded
   * - 2
     - C
     - ``gzws_lsu_coalesce``
     - the coalescer takes the sub-warp; offsets written into the slot
   * - 3
     - C
     - ``gzws_lsu_coalesce``
     - leader and joining lanes, access into the buffer before T
   * - 4
     - T
     - ``gzws_lsu_tags``
     - lookup, outcome and state update, data request registered
   * - 5
     - D
     - ``gzws_lsu_data``
     - column RAMs read at {set, way}
   * - 6
     - S
     - ``gzws_lsu_gather``
     - words routed to lanes by their offsets, slot complete, return picked
   * - 7
     - R
     - ``gzws_lsu_gather``
     - record read from the slot into the writeback register
   * - 8
     -
     -
     - ``writeback_valid`` high

Every stage moves one access per cycle, so a stream of one-line sub-warps runs
at one sub-warp per cycle in and out. No ready crosses more than one stage:
``dispatch_ready`` is a flop of the input buffer occupancy and the free-slot
count, the tag stage's stall reaches only the two-entry buffer in front of it
and C sees it a cycle later through a registered ready, and every signal that
T reads from the fill unit, the MSHR file and the request queue is a flop.

The tag stage takes accesses in acceptance order, so every sub-warp takes
effect there in the order ``dispatch`` accepted it. A store hit writes the
array in D before a later load reads it, a store's write and a miss's read
leave the queue in T order, and the memory side keeps per-line order, so a
read always sees every earlier store. A store to a line whose read is
outstanding marks its MSHR no-install: the fill serves the loads merged before
the store and leaves the way INVALID, and a load of that line behind the store
waits in T until the fill frees the way.

The protocol models (see :doc:`verification_lsu`) fixed the following timing,
which the RTL keeps:

* The fill register is loaded at the end of the cycle that takes a read
  response. In the next cycle the fill holds D for the cycle after, and T
  sends no hit or store hit to D, and the install uses D two cycles after the
  response was taken. An install in the first cycle after the response would
  meet a hit that T had already sent to D.
* The install reads the MSHR's no-install bit in the install cycle, so a store
  that reaches T between the response and the install leaves the way INVALID.
* A load that merges in the install cycle still sees the way PENDING and takes
  its MSHR from the way state at the start of the cycle. It is appended behind
  the target served in that cycle and served by the same fill.
* A store, or a load of a no-install line, that meets its line in the install
  cycle waits one cycle.
* A read counts as outstanding from its request-queue entry until its install,
  including the response port and the fill register.
* Any way that is not PENDING can be the victim and any free MSHR can be
  taken. The RTL uses a round-robin pointer per set and the lowest free MSHR.

.. list-table:: Units
   :header-rows: 1

   * - Module
     - Role
   * - ``gzws_lsu``
     - wiring only
   * - ``gzws_lsu_addr``
     - input buffer, registered ready, slot allocation, lane addresses
   * - ``gzws_lsu_coalesce``
     - line grouping, store words, one access per cycle
   * - ``gzws_lsu_tags``
     - buffer before T, tag and way-state flops, outcome, replacement
   * - ``gzws_lsu_mshr``
     - MSHR file with target lists
   * - ``gzws_lsu_fill``
     - fill register, install, target serving, D hold, response checks
   * - ``gzws_lsu_data``
     - column RAMs and the S register
   * - ``gzws_lsu_gather``
     - slots, lane select, complete bits, round-robin return
   * - ``gzws_lsu_memq``
     - in-order request queue, write-acknowledge count
   * - ``gzws_lsu_csr``
     - registers, counters, error record, invalidation

Accept and address
~~~~~~~~~~~~~~~~~~

The accept and address unit (``gzws_lsu_addr``) takes one sub-warp per cycle
from the dispatch port, gives it a gather slot and forms the line address and
word offset of every lane. Stages A and B of the pipeline share one cycle, so
a sub-warp taken by ``dispatch`` in cycle 0 is offered to the coalescer in
cycle 2.

An accepted sub-warp is written into a two-entry input buffer (a
``gzws_fifo``) at the end of its handshake cycle. The opcode is decoded to
``lsu_op_e`` on the way in, and only the fields that the unit uses are kept:
tag, opcode, ``imm``, lane valid, lane rows and operands 0 and 1.

In every cycle in which the address register is empty or is taken by the
coalescer, the head of the buffer leaves. In that cycle it takes the slot held
in ``slot_pick_q``, its slot entry (tag, opcode, lane valid and rows) is
written through ``addr_gather_alloc_*``, and ``operand[0][l]`` + ``imm`` is
formed for every lane. The address register is loaded at the end of the cycle
with the slot, the opcode, the lane valid mask, the store data, and per lane
the line (address bits 31 down to log2(``NUM_LANES``) + 2) and the word offset
(the bits below them, down to bit 2). Bits 1 and 0 are dropped. In the next
cycle ``addr_gather_offsets_*`` writes the offsets into the slot, once per
sub-warp, while the register is offered to the coalescer. The register holds
its sub-warp until ``coalesce_addr_ready_b``.

``dispatch_ready`` is a flop that depends on registered state and on the
events of the current cycle, never on a stall further on. Its next value is

  ``!csr_addr_hold`` and (*F* > *O*) and (*O* <= 1),

where *O* is the buffer occupancy after the cycle and *F* the free slots after
the cycle. Every sub-warp in the buffer therefore has a free slot, and the
head never waits for one. A pop lowers *O* and *F* by one each, so it leaves
*F* > *O* unchanged and only relaxes the occupancy limit. The RTL forms
*F* > *O* before the pop is known and lets the pop select only the occupancy
term, because the pop arrives late from the coalescer's line compare.
``dispatch_ready`` is low in reset and rises at the first rising edge after
it. ``csr_addr_hold`` lowers it from the next cycle, and a sub-warp taken in
the cycle the hold rises is processed as usual.

Free slots are kept as a vector with one bit per slot and a count. The pick
for the next allocation is registered: at the end of each cycle
``slot_pick_q`` is loaded with the lowest free slot of the vector as it will
be after that cycle. Both candidates (with and without the current pick) are
formed from registered state, and the pop selects one of them. A slot returned
by the gather unit is registered first and joins the vector one cycle later,
so it counts in *F* from the cycle after its return and can be taken from the
second cycle after its return. This keeps the return arbitration of the gather
unit off the pick path, and at 64 slots it costs no throughput.

``addr_csr_accept_valid`` and ``addr_csr_accept_op`` are registered and pulse
in the cycle after each handshake. ``addr_csr_busy`` is high while the buffer
or the address register holds a sub-warp.

.. list-table::
   :header-rows: 1

   * - Register
     - Content
   * - ``u_buffer``
     - two accepted sub-warps, 1,118 bits each at the default sizes
   * - ``dispatch_ready_q``
     - ``dispatch_ready``
   * - ``slot_free_q``, ``slot_free_count_q``
     - free slots as a vector, and their number
   * - ``slot_pick_q``
     - lowest free slot, taken by the next pop
   * - ``slot_return_valid_q``, ``slot_return_slot_q``
     - slot returned by the gather unit in the previous cycle
   * - ``subwarp_b_q``, ``subwarp_valid_b_q``
     - address register (``lsu_subwarp_t``) and its valid bit
   * - ``subwarp_loaded_b_q``
     - the address register was loaded in the previous cycle (offsets write)
   * - ``accept_valid_q``, ``accept_op_q``
     - handshake of the previous cycle and its opcode, for the counters

Coalescer
~~~~~~~~~

The coalescer (``gzws_lsu_coalesce``) splits a sub-warp into line accesses.
It takes the address register into its own sub-warp register in any cycle in
which it is empty or its last access leaves, so consecutive sub-warps follow
each other without a gap. The lowest remaining valid lane leads each access,
and every remaining lane whose line equals the leader's joins it. One access
leaves per cycle into the buffer in front of the tag stage when
``tags_coalesce_ready`` is high, and its lanes are then removed from the
remaining mask. A sub-warp whose lanes fall in *k* lines therefore spends *k*
cycles in the coalescer, and a coalesced stream of one-line sub-warps leaves
one access per cycle.

.. list-table::
   :header-rows: 1

   * - Field of ``access_t``
     - Value
   * - ``slot``
     - the sub-warp's slot
   * - ``write``
     - 1 for SW
   * - ``last``
     - no remaining lane outside this access
   * - ``line``
     - the leader's line
   * - ``lanes``
     - the joined lanes
   * - ``word_mask``, ``words``
     - SW: bit *w* is set and word *w* holds the store data of a joined lane
       whose offset is *w*; every other word is zero. LW: zero

When several joined lanes store one word, the lowest of them supplies it.

A sub-warp with an illegal opcode, or with no valid lane, makes no access. It
stays one cycle in the coalescer, in which ``coalesce_gather_done_*`` names its
slot and the address register is taken again. An illegal opcode also pulses
``coalesce_csr_illegal`` in that cycle, whether or not the sub-warp has a
valid lane.

Two parts of the work are moved out of the access cycle. The store offsets
are decoded to one bit per word of the line when the sub-warp is taken (zero
for loads, so load accesses carry no words), and the leader's line is kept in
a register. The next leader's line is selected at the end of each access
cycle, from the lanes that remain after it.

.. list-table::
   :header-rows: 1

   * - Register
     - Content
   * - ``subwarp_valid_c_q``
     - the sub-warp register holds a sub-warp
   * - ``retire_c_q``, ``illegal_c_q``, ``store_c_q``
     - no access (illegal opcode or no valid lane), illegal opcode, SW
   * - ``remaining_c_q``
     - valid lanes not yet carried by an access
   * - ``slot_c_q``
     - the sub-warp's slot
   * - ``leader_line_c_q``
     - line of the lowest remaining lane
   * - ``lane_line_c_q``
     - line of every lane
   * - ``lane_word_c_q``
     - word of the line that each lane stores, one-hot, zero for LW
   * - ``store_data_c_q``
     - store data of every lane

Front-end timing
~~~~~~~~~~~~~~~~

The hit latency of 8 cycles leaves no spare cycle in the front end. The
cycles of a load that hits, counted from its dispatch handshake into an idle
unit, are:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - dispatch
     - handshake, sub-warp written into the input buffer
   * - 1
     - A and B
     - slot taken and its entry written, lane addresses formed, address
       register loaded
   * - 2
     - B
     - offsets written into the slot, sub-warp taken into the coalescer
   * - 3
     - C
     - first access into the buffer in front of the tag stage
   * - 4 to 7
     - T, D, S, R
     - tag lookup, data-array read, lane select, return into the writeback
       register
   * - 8
     - writeback
     - ``writeback_valid`` high

The unit testbenches measure cycles 0 to 3. The stages after C are budgeted
as the tag, data, gather and return units are specified.

The paths that start or end in these units are the following.

.. list-table::
   :header-rows: 1

   * - Path
     - Logic
   * - buffer head to ``subwarp_b_q``
     - read select of the buffer, one 32-bit add
   * - ``slot_free_q`` to ``slot_pick_q``
     - two lowest-bit picks over ``NUM_SLOTS`` bits in parallel, each with its
       encode, then the select by the pop
   * - ``leader_line_c_q`` to ``coalesce_addr_ready_b``
     - 16 line compares, the OR of the remaining lanes that do not match
   * - ``coalesce_addr_ready_b`` to the flops of A and B
     - pop, ``dispatch_ready`` select, free count, enables of the address
       register and the slot vector
   * - ``leader_line_c_q`` to ``words``
     - 16 line compares, then per word a balanced tree of two-way selects
       whose select bits come from a parallel OR tree
   * - ``leader_line_c_q`` to ``leader_line_c_q``
     - 16 line compares, a lowest-bit pick over the lanes, a 16-way AND-OR
       select of the line

The two units were synthesized together at the default sizes with the
project's flow settings and timed at the slow corner before placement, so
without wire delay. They take 36,720 cells. The longest path between
registers, 0.96 ns, runs from ``leader_line_c_q`` through the line compare,
``coalesce_addr_ready_b`` and the pop to ``slot_free_count_q``. The longest
path to an output, 0.93 ns, ends at the store words of the access, which go
into the buffer in front of the tag stage. Without the
registered leader line, the lowest-lane pick and a 26-bit select would come
before the compare on each of these paths.

Tag stage
~~~~~~~~~

The tag stage (``gzws_lsu_tags``) decides the outcome of one line access per
cycle. Accesses from the coalescer enter a two-entry buffer, and the access
at its head is looked up, decided and written back in the same cycle. The
tags and way states are flops, so two accesses in consecutive cycles see
each other's updates without a bypass.

The head of the buffer always sits in entry 0 and the second entry moves up
when the head leaves. ``tags_coalesce_ready`` is a flop whose next value is
"occupancy after this cycle is at most one". It is low in reset and rises at
the first rising edge after it. A stall in T therefore reaches the coalescer
one cycle later, and a stream that passes T every cycle keeps one entry in
the buffer and never loses a cycle.

The line of the head splits into the set (its low ``SET_W`` bits) and the line
tag (the rest). Every way of the set is read through a set select, a way
matches when it is not INVALID and its tag equals the line tag, and the
fields of the matching way (state, MSHR index, target count and no-install
copies) are taken by an OR over the one-hot match. A line is in at most one
way of its set, because a miss allocates only when no way matches.

.. list-table::
   :header-rows: 1

   * - Register
     - Content
   * - ``buffer_q``, ``buffer_count_q``
     - the two buffered accesses (``access_t``) and their number
   * - ``ready_q``
     - ``tags_coalesce_ready``
   * - ``state_q``
     - ``way_state_e`` of every set and way, reset to INVALID
   * - ``tag_q``
     - line tag of every set and way, valid while the way is not INVALID
   * - ``way_mshr_q``
     - MSHR that owns a PENDING way
   * - ``way_count_q``, ``way_no_install_q``
     - copies of the owning MSHR's target count and no-install bit, kept for
       PENDING ways
   * - ``victim_pointer_q``
     - round-robin replacement pointer of every set
   * - ``data_valid_q``, ``data_request_q``
     - the D request of a hit (``tags_data_valid_d``, ``tags_data_request_d``)

Outcomes
^^^^^^^^

The outcome of every cycle is driven on ``tags_csr_outcome``. A stalled
cycle names the first cause that applies, in the order of ``outcome_e``
(INSTALL, FILL, NO_INSTALL, TARGETS, MSHRS, WAYS, QUEUE). In the table,
*install line* means that ``fill_tags_install_valid`` is high and
``fill_tags_install_line`` equals the access's line, *hold* is
``fill_tags_d_hold``, *space* is ``memq_tags_space`` and *full* means that the
way's target count copy equals ``MSHR_TARGETS``.

.. list-table::
   :header-rows: 1

   * - Access
     - Line state
     - Condition
     - Outcome
   * - LW
     - VALID
     - hold
     - STALL_FILL
   * - LW
     - VALID
     - no hold
     - LOAD_HIT
   * - LW
     - PENDING
     - no-install copy set, install line
     - STALL_INSTALL
   * - LW
     - PENDING
     - no-install copy set
     - STALL_NO_INSTALL
   * - LW
     - PENDING
     - full
     - STALL_TARGETS
   * - LW
     - PENDING
     - otherwise, also in the install cycle
     - LOAD_MERGE
   * - LW
     - not present
     - no free MSHR, else every way PENDING, else no space
     - STALL_MSHRS, STALL_WAYS, STALL_QUEUE
   * - LW
     - not present
     - otherwise
     - LOAD_MISS
   * - SW
     - any
     - install line
     - STALL_INSTALL
   * - SW
     - VALID
     - hold
     - STALL_FILL
   * - SW
     - any
     - no space
     - STALL_QUEUE
   * - SW
     - VALID, PENDING, not present
     - otherwise
     - STORE_HIT, STORE_PENDING, STORE_MISS

A stalled access stays at the head and is decided again in the next cycle.
The actions of the passing outcomes are listed below. Every store pushes its
write (``write`` = 1, ``word_mask`` and ``data`` from the access) into the
request queue, and a store with ``last`` set pulses ``tags_gather_done_*``
for its slot.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Action
   * - LOAD_HIT
     - D read of {set, way} with ``serve`` = 1, ``serve_words`` = 0 and the
       target {slot, lanes}
   * - LOAD_MERGE
     - ``tags_mshr_merge_*`` appends {slot, lanes} to the way's MSHR, and the
       way's count copy is incremented
   * - LOAD_MISS
     - the victim way becomes PENDING with the new tag, the MSHR index
       ``mshr_tags_free_index``, count copy 1 and no-install copy 0;
       ``tags_mshr_alloc_*`` fills the MSHR, a read (``mshr`` = the index) is
       queued, and the set's pointer moves past the victim
   * - STORE_HIT
     - D write of {set, way} in the columns of ``word_mask``, ``serve`` = 0
   * - STORE_PENDING
     - ``tags_mshr_no_install_*`` marks the way's MSHR, and the way's
       no-install copy is set in the same cycle
   * - STORE_MISS
     - no change to the cache

The victim is the first way at or after the set's pointer that is not
PENDING. The way being installed is PENDING until the end of its install
cycle, so a miss in the same set never picks it.

At the end of the cycle the way state is written in this order, a later write
winning: the invalidation (``csr_tags_invalidate`` turns every VALID way
INVALID), the miss, and the install, which sets the installed way VALID when
``fill_tags_install_keep`` is high and INVALID otherwise. A merge in the
install cycle also updates the count copy of the installed way, which the
install makes irrelevant.

Timing
^^^^^^

An access offered by the coalescer in cycle *n* is in the buffer at the end of
*n*, is decided in *n* + 1, uses D in *n* + 2 and reaches S in *n* + 3. The
D request is a register loaded at the end of the T cycle.

The longest path of the unit starts at the head's set index and runs through
the set select (64:1 at the default sizes) of tags and states, four 20-bit
compares, the one-hot select of the copies, the outcome and the write
enables of the way state. Every other input of the outcome is a flop:
``memq_tags_space`` (the queue's registered count), ``fill_tags_d_hold``,
``fill_tags_install_*`` (the fill register's line and phase) and
``mshr_tags_free_valid`` and ``mshr_tags_free_index`` (the registered pick).
The targets-full decision reads the way's count copy, so no lookup through
the MSHR index follows the compare. The stall goes only to the buffer count,
the buffer entries and ``ready_q``.

MSHR file
~~~~~~~~~

The MSHR file (``gzws_lsu_mshr``) holds ``NUM_MSHRS`` entries in flops. An
entry is FREE, WAITING (its read is queued or outstanding and its way
PENDING) or SERVING (the line is installed and targets remain).

.. list-table::
   :header-rows: 1

   * - Register
     - Content
   * - ``state_q``
     - ``mshr_state_e`` of every entry, reset to FREE
   * - ``read_sent_q``
     - the memory side has taken the entry's read
   * - ``line_q``, ``way_q``
     - line and way of the entry's read
   * - ``no_install_q``
     - a store has reached the line while the entry was WAITING
   * - ``count_q``
     - number of targets, 1 to ``MSHR_TARGETS``
   * - ``targets_q``
     - ``MSHR_TARGETS`` targets (``target_t``, {slot, lanes}) per entry
   * - ``free_valid_q``, ``free_index_q``
     - the free entry offered to T (``mshr_tags_free_*``)

An allocation moves the entry from FREE to WAITING with target 0, count 1 and
the no-install bit clear. A merge writes the target at index ``count_q`` and
increments the count, and T only merges when the count is below
``MSHR_TARGETS``. A no-install update sets the bit. ``fill_mshr_install_valid``
moves the fill's entry to SERVING and ``fill_mshr_release_valid`` frees it.
An allocation clears ``read_sent_q``, and the bit is set when a read with the
entry's index is taken on the memory request port, which the MSHR file
watches. An entry is allocated in the cycle T pushes its read, which can then
wait in the request queue for many cycles, so ``mshr_fill_waiting`` is high
only for an entry that is WAITING with its read taken. A response naming an
entry whose read is still queued is therefore dropped as stray.
A merge can arrive in the install cycle, because T still sees the way
PENDING. It is counted like any other, and the fill serves it after the
targets before it.

The fill reads one entry through ``fill_mshr_index`` and one target through
``fill_mshr_target_index``. These outputs are selects of flops by flops.

The free pick is a register. At the end of every cycle it is loaded with the
lowest FREE entry of the current state, leaving out the entry it named when T
has allocated that entry in this cycle. When T has not allocated, a valid
pick is kept. Both candidates are formed from registered state, and the
allocate signal from T, which arrives late, only chooses between them. The
pick therefore never names the entry allocated in the previous cycle. Entries
freed in a cycle can be picked from the next cycle on.

``mshr_csr_busy`` is high while any entry is not FREE.

Fill
~~~~

The fill unit (``gzws_lsu_fill``) takes read responses into its fill
register, installs the line in the data array and serves the MSHR's targets
from the register. Memory responses are accepted only while the register is
free. ``mem_response_ready`` is a flop whose next value is "the register is
free after this cycle". It is low in reset and rises at the first rising edge
after it.

A read response accepted in cycle *c* is handled as follows.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Phase
     - Work
   * - *c*
     - (free)
     - handshake; the register takes the MSHR index, error bit and line data
   * - *c* + 1
     - CHECK
     - the entry named by the response must be WAITING with its read taken
       by the memory side (``mshr_fill_waiting``), else the response is
       dropped and ``fill_csr_protocol_error`` pulses; the entry's line and
       way are copied into the register; ``fill_tags_d_hold`` is high
   * - *c* + 2
     - INSTALL
     - ``fill_tags_install_*`` and ``fill_mshr_install_valid``; every column of
       {set, way} is written; target 0 is served
   * - *c* + 3 on
     - SERVE
     - one further target per cycle; in the cycle that serves the last
       counted target, or in the first cycle with none left,
       ``fill_mshr_release_valid`` pulses and the register is freed

A serve is a D request with ``serve`` = 1 and ``serve_words`` = 1, whose words
are the line held in the register and whose target is the MSHR's target at
``fill_mshr_target_index``. The install request has ``access`` = 1,
``write`` = 1 and every column set. The data unit registers the words of a
serve for S, so the register can be freed in the cycle of its last serve.

``fill_tags_install_keep`` is "no read error and the MSHR's no-install bit
clear", read through ``fill_mshr_index`` in the install cycle itself. A store
that reaches T in *c* + 1 therefore still keeps the line out of the cache,
and a store in *c* + 2 waits one cycle in T.

The register is never freed in the install cycle, because a load can still
merge there and the fill cannot see the merge until the next cycle. A fill
with one target therefore keeps the register for three cycles, and the next
read response can be accepted in *c* + 4. A fill with *k* targets, *k* >= 2,
frees it at the end of *c* + *k* + 1.

D hold
^^^^^^

``fill_tags_d_hold`` is a flop that is high in every cycle before a cycle in
which the fill uses D, so T sends no hit into D in that cycle. Its next value
depends on the phase of the current cycle.

.. list-table::
   :header-rows: 1

   * - Phase in this cycle
     - Next value of the hold (the fill uses D two cycles later)
   * - free
     - a read response is accepted
   * - CHECK
     - ``mshr_fill_waiting``
   * - INSTALL
     - the registered count is at least 2
   * - SERVE, serving target *i*
     - *i* + 2 < count

Until the install cycle has passed, a merge in the current cycle adds a
target that the registered count does not yet show, so the CHECK and INSTALL
rows assume one more target than registered. A hit is therefore held in the
install cycle of every fill and, when the registered count is two or more, in
the cycle after it. A merge in the cycle before a serve cannot meet a hit,
because T handles one access per cycle.

Errors
^^^^^^

A read response with its error bit set installs nothing. The array is not
written, the way is left INVALID, every target is served zero words, and
``fill_csr_read_error`` pulses in the install cycle with the line on
``fill_csr_error_line``. A read response whose entry is not WAITING, or whose
read the memory side has not taken, is dropped in the CHECK cycle and changes
no state.

Write acknowledges never use the fill register. One is accepted in any cycle
in which ``mem_response_ready`` is high, and it reaches the request queue one
cycle later on ``fill_memq_ack_valid`` and ``fill_memq_ack_error``, both
flops.

.. list-table::
   :header-rows: 1

   * - Register
     - Content
   * - ``phase_q``
     - free, CHECK, INSTALL or SERVE, reset to free
   * - ``mshr_q``, ``error_q``, ``line_data_q``
     - the response's MSHR index, error bit and line (512 bits at the default
       sizes)
   * - ``line_q``, ``way_q``
     - line and way of the entry, copied in the CHECK cycle
   * - ``served_q``
     - index of the next target to serve
   * - ``response_ready_q``
     - ``mem_response_ready``
   * - ``d_hold_q``
     - ``fill_tags_d_hold``
   * - ``ack_valid_q``, ``ack_error_q``
     - write acknowledge of the previous cycle

The fill's paths are short. The install address and the words come from the
register, the no-install bit through a 32:1 select by a flop, and the target
through a select of the 256 target flops by two flops, which ends at the
serve register of the data unit. ``fill_csr_busy`` is high while the register
is not free.

Data array
~~~~~~~~~~

The data array (``gzws_lsu_data``) keeps the lines of the L1 in ``NUM_LANES``
single-port column RAMs (``gzws_ram_1rw``), each ``L1_SETS`` x ``L1_WAYS``
words deep and 32 bits wide. Column *c* holds word *c* of every line at address
{set, way}, or at the set alone in a one-way cache. At the default sizes these
are sixteen 256 x 32 RAMs, which synthesis maps to ``fakeram7_256x32``. The
macros have no write mask, so a store enables only the columns it writes.

D takes one request per cycle, from the fill unit or from the tag stage. The
fill keeps T out of D with ``fill_tags_d_hold``, so the two never request in
the same cycle. The request multiplexer still selects the fill first, and a
bound assertion reports a cycle with both.

.. list-table::
   :header-rows: 1

   * - Request
     - Array in D
     - Output in S
   * - load hit (tag stage)
     - every column read at {set, way}
     - the RAM outputs, with the request's target
   * - store hit (tag stage)
     - the columns named by ``columns`` written
     - none
   * - install (fill)
     - every column written with the line, or no access after a read error
     - the request's words, with target 0
   * - target serve (fill)
     - no access
     - the request's words, with the next target

The S register is loaded at the end of D.

.. list-table::
   :header-rows: 1

   * - Register
     - Content
     - Reset
   * - ``serve_valid_q``
     - a serve is in S
     - yes
   * - ``serve_words_q``
     - S sends the registered words rather than the RAM outputs
     - yes
   * - ``serve_target_q``
     - slot and lanes of the serve
     - yes
   * - ``serve_line_q``
     - the words of a fill serve, loaded only when the request sends words
     - no

In S, ``data_gather_serve_s`` carries the target and, per word, either the RAM
read data or ``serve_line_q``. The fill register is therefore free to take the
next response while its last line is still in S.

Gather slots and return
~~~~~~~~~~~~~~~~~~~~~~~

The gather (``gzws_lsu_gather``) holds one slot per accepted sub-warp until its
record has been returned. The slots are flops, indexed by the slot number that
the address unit allocates.

.. list-table::
   :header-rows: 1

   * - Field per slot
     - Bits (default sizes)
     - Written
     - Reset
   * - busy
     - 1
     - set at allocation, cleared when the issue stage takes the record
     - yes
   * - entry: tag, op, lane valid, lane rows
     - 62
     - at allocation (A)
     - no
   * - word offset per lane
     - 64
     - in B
     - no
   * - arrival, one bit per lane
     - 16
     - cleared at allocation, set in S for each lane served
     - yes
   * - data, one word per lane
     - 512
     - in S, for each lane served
     - no
   * - complete
     - 1
     - set from S, T or C, cleared when R reads the slot
     - yes

A field without reset is always written before it is read. The entry is written
at allocation, the offsets in B before any access of the slot reaches D, and a
data word counts only where its arrival bit is set. At the default sizes the
slots hold 41,984 flops, 32,768 of them data words.

A load is served in S one target at a time. The offsets of the served slot are
read with the registered slot number of the serve, each lane of the target takes
the word of the line at its own offset, and its arrival bit is set. The slot is
complete when every valid lane has arrived once this cycle's lanes are counted,
and its complete bit is set at the end of S. A store slot completes on
``tags_gather_done_valid_t``, which T raises when the store's last access
passes it. A sub-warp with an illegal opcode or without a valid lane completes
on ``coalesce_gather_done_valid_c``. Each source sets the bit of its own slot,
so completions from S, T and C in one cycle never compete for a write port.

R returns one slot per cycle through the writeback register. Its choice is
made a cycle ahead and held in a one-hot pick register. Whenever that register
is empty or its slot leaves, a new slot is picked round-robin from the slots that
will be complete at the start of the next cycle, which are the complete bits
together with this cycle's S completions, less the slot that is leaving. The
search starts above the last slot picked, which has its own register. In R the
picked row is read with the one-hot pick (an AND-OR over the slots) into the
writeback register and its complete bit is cleared. The slot stays busy until
the issue stage takes the record, and then ``gather_addr_free_valid`` returns it
to the accept unit, so at most ``NUM_SLOTS`` sub-warps are ever between the
dispatch and the writeback handshakes.

.. list-table::
   :header-rows: 1

   * - Register
     - Content
     - Reset
   * - ``pick_valid_q``, ``pick_q``
     - the slot that R returns next, one-hot
     - yes
   * - ``last_pick_q``
     - the slot picked last, where the round-robin search resumes
     - yes
   * - ``writeback_valid_q``, ``writeback_record_q``
     - the record on the writeback port
     - yes
   * - ``writeback_slot_q``
     - the slot of that record, freed when the record is taken
     - no

The record carries the entry's tag, lane valid and lane rows, and ``taken`` is
zero. ``write`` is ``tag.dst_valid`` for loads and illegal opcodes and zero for
stores. The data is the slot's word in every lane whose arrival bit is set and
zero elsewhere, which covers stores, illegal opcodes, invalid lanes and lanes
never served. Lanes served after a read error arrive with zero data.

.. list-table:: Cycles of the last three stages
   :header-rows: 1

   * - Cycle
     - Load whose last target is in D in cycle *t*
     - Store or illegal slot whose done pulse is in cycle *t*
   * - *t*
     - D: array read or fill serve
     - complete bit set at the end of the cycle
   * - *t* + 1
     - S: lane select, arrival, complete bit and pick at the end of the cycle
     - pick at the end of the cycle
   * - *t* + 2
     - R: row read into the writeback register
     - R
   * - *t* + 3
     - ``writeback_valid``
     - ``writeback_valid``

A load therefore spends three cycles from D to ``writeback_valid``. Done pulses
from T and C reach the pick only through the complete bits, one cycle later
than an S completion, because T raises its pulse late in its outcome logic.
This delays store and illegal records by one cycle and no load. A slot is never
read for return in the cycle its last lane arrives.

While ``writeback_ready`` is low the writeback register and the pick register
hold, and further completions only set complete bits. With ``writeback_ready``
high a record leaves every cycle in which a slot is complete. A complete slot
waits for at most ``NUM_SLOTS`` returns of other slots, one of them the record
already in the writeback register. ``gather_csr_busy`` is high while any slot
is busy, which includes the slot of a record that waits on the writeback
port.

Memory request queue
~~~~~~~~~~~~~~~~~~~~

The memory request queue (``gzws_lsu_memq``) is a ``gzws_fifo`` of
``MEM_QUEUE_DEPTH`` requests. T pushes a read for each primary miss and a write
for each store access in the order it decides them, and the head is presented
on the memory request port. ``memq_tags_space`` is high while the registered
count is below the depth, so every push that T makes on it is taken, and a
push meeting the departure of the head still needs that space.

The queue counts writes sent and not yet acknowledged in an 8-bit register. The
count rises at a write's request handshake and falls with each acknowledge that
the fill unit passes on. A write at the head is not presented while 255 writes
(``WRITES_OUTSTANDING_MAX``) are outstanding, and the requests behind it wait
with it because the queue keeps its order. Only the queue's own writes raise the
count, so a presented request is never withdrawn. The acknowledge reaches the
queue one cycle after its response handshake, so a write sent in that cycle is
never the one acknowledged, and an acknowledge while the count is zero is
dropped and raises ``memq_csr_protocol_error``. An acknowledge with its error bit
set raises ``memq_csr_write_error``. ``memq_csr_busy`` is high while a request is
queued or a write is outstanding.

.. list-table::
   :header-rows: 1

   * - Register
     - Content
     - Reset
   * - queue entries
     - requests in order
     - no
   * - queue pointers and count
     - head, tail and occupancy
     - yes
   * - ``writes_outstanding_q``
     - writes sent and not acknowledged
     - yes

Timing of the data, gather and queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit was synthesized alone at the default sizes with the project's flow
configuration and SDC (2.5 ns clock, 0.5 ns input and output delays) and timed
at the slow corner before placement, so the figures below contain no wire delay
and ideal clocks. Layout of these units has not been run.

.. list-table::
   :header-rows: 1

   * - Path
     - Logic
     - Delay before placement
   * - D request to the column RAMs
     - fill valid selects the request, column enables
     - 0.75 ns after the input, 50 ps RAM setup
   * - S lane select
     - 64:1 offset read by the registered slot, 16:1 word select per lane,
       write enables of the data words
     - 0.77 ns after the serve input
   * - S pick
     - arrival check per slot, prefix-OR round-robin over 64 slots, pick
       register
     - 0.74 ns after the serve input
   * - R row read
     - one-hot pick to 573 record bits, AND-OR over 64 slots
     - 0.60 ns from the pick register
   * - ``writeback_ready`` to ``gather_addr_free_valid``
     - leave condition, buffers
     - 0.41 ns after the input
   * - request queue
     - head, write limit, acknowledge count
     - 1.40 ns slack, worst of the unit

The serve input is a register of the data unit (the target) and the RAM outputs,
which arrive 0.22 ns after the clock plus a 2:1 select, both inside the 0.5 ns
input budget. The longest paths of the gather into its registers, from the
serve input to the data words and to the pick register, end at 1.27 ns and
leave about 1.2 ns for wires across the slot array.
The round-robin arbitration is kept off the row read because the row read
drives 64 x 573 AND-OR inputs from the pick, and the pointer of the arbiter is
the registered last pick rather than a value derived from the new grant, so no
second pass over 64 bits follows the grant.

Register block
~~~~~~~~~~~~~~

``gzws_lsu_csr`` is the unit's APB3 slave. It holds the control and error
registers and the counters of the register manual's load-store unit chapter,
and it runs the invalidation command. The bus logic is that of the issue
stage's ``gzws_csr``. An access acts in the first cycle of its access phase,
where the offset is decoded, the read data is selected and any write is
performed at the end of the cycle. The response is registered and
``apb_pready`` is asserted in the next cycle, which gives every transfer one
wait state and keeps the read multiplexer off the bus outputs.

.. list-table:: Registers of ``gzws_lsu_csr``
   :header-rows: 1

   * - Register
     - Bits
     - Holds
     - Reset
   * - ``apb_pready_q``, ``apb_prdata_q``, ``apb_pslverr_q``
     - 1, 32, 1
     - the response of the access that acted in the previous cycle
     - 0
   * - ``invalidating_q``
     - 1
     - an invalidation command is waiting, drives ``csr_addr_hold``
     - 0
   * - ``error_valid_q``, ``error_overflow_q``
     - 1, 1
     - ``ERROR_STATUS.VALID`` and ``OVERFLOW``
     - 0
   * - ``error_cause_q``
     - 3
     - ``ERROR_STATUS.CAUSE``
     - ``CAUSE_NONE``
   * - ``error_line_q``
     - ``LINE_W``
     - line of a recorded read error, read back with the word and byte bits
       as zero
     - 0
   * - ``error_q``, ``irq_enable_q``
     - 4, 4
     - ``ERROR`` and ``IRQ_ENABLE``
     - 0, 0xF
   * - ``irq_q``
     - 1
     - ``irq``
     - 0
   * - ``outcome_q``
     - 4
     - the tag stage's outcome of the previous cycle
     - ``OUTCOME_IDLE``
   * - ``counter_q``
     - 13 x 32
     - the counters, in register order
     - 0

At the default sizes the unit has about 500 flops, 416 of them counters.

Counters
^^^^^^^^

Each counter has its own enable, set by its event or by a write to its
offset, and the write selects zero over the increment. ``LOADS`` and
``STORES`` count ``addr_csr_accept_valid`` by ``addr_csr_accept_op``, so an
illegal sub-warp is counted by neither. The other eleven counters decode
``outcome_q``, so a tag outcome is counted at the end of the cycle after the
one in which the tag stage decided it. ``tags_csr_outcome`` leaves the end of
the tag stage's lookup, the longest path of the unit, and registering it
there keeps the decode and the 352 enables of the tag counters off that path.
A write to a tag counter therefore drops the outcome of the cycle before its
first access cycle, and counts the outcome of that cycle in the next one.

Error record
^^^^^^^^^^^^

Five event inputs feed the error logic: ``fill_csr_read_error``,
``memq_csr_write_error``, ``fill_csr_protocol_error``,
``memq_csr_protocol_error`` and ``coalesce_csr_illegal``. They set their bits
of ``ERROR`` directly, the two protocol inputs the same bit. The record takes
the lowest cause among them with a fixed priority. ``OVERFLOW`` is set when
an error arrives while ``VALID`` stays set, or when more than one of the five
inputs is high. A write of one to ``VALID`` is applied ahead of
the errors of the same cycle, as in the issue stage, so the clear never loses
an error. ``error_line_q`` takes ``fill_csr_error_line`` only when the
recorded cause is a read error.

``irq_q`` is loaded every cycle with whether ``error_q`` and
``irq_enable_q`` share a set bit, so ``irq`` is a register output and follows
both registers by one cycle.

Invalidation
^^^^^^^^^^^^

A write of one to ``CONTROL.INVALIDATE`` sets ``invalidating_q`` unless it is
already set. ``csr_addr_hold`` is ``invalidating_q`` itself, and the address
unit folds it into the next value of its registered ``dispatch_ready``.
``csr_tags_invalidate`` is high while ``invalidating_q`` is set and
``addr_csr_busy``, ``gather_csr_busy``, ``mshr_csr_busy`` and
``fill_csr_busy`` are all low, and the same condition clears
``invalidating_q`` at the end of the cycle, so the pulse lasts exactly one
cycle. ``memq_csr_busy`` is left out because queued writes and missing
acknowledges cannot install a line.

``dispatch_ready`` can still be high in the first cycle of the invalidating
state, because the address unit computed it before ``csr_addr_hold`` rose, and
``addr_csr_busy`` shows only sub-warps already in its buffer. When the unit is
otherwise idle, a sub-warp accepted in that cycle enters the input buffer as
the lines are invalidated and reaches the tag stage after them, which is the
order the register manual states.

Register block timing
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Path
     - Logic
     - Why it meets 2.5 ns
   * - ``apb_paddr`` to ``apb_prdata_q``
     - 12-bit offset compares, an AND-OR select over 24 words
     - a few gate levels, no adder
   * - counter to counter
     - 32-bit increment and a select for the clear
     - one add, about 1.1 ns at the slow corner
   * - ``outcome_q`` and ``addr_csr_accept_*`` to the counter enables
     - a 4-bit compare and an OR with the write decode
     - both sources are flops
   * - ``tags_csr_outcome`` to ``outcome_q``
     - none
     - the tag stage's path ends at one flop input
   * - busy inputs to ``csr_tags_invalidate`` and on to the tag stage
     - a five-input AND, then the fanout to the way-state enables
     - the busy inputs are OR trees over flops (at most 128 slot and 32 MSHR
       bits), and the fanout of at most 512 enables is a buffer tree of four
       levels
   * - error inputs to the error registers
     - priority select, one-hot test, record enable
     - five inputs, a few gate levels
