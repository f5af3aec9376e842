Verification
============

The block is verified at its ports by a SystemVerilog testbench that runs
test kernels against a transaction-level reference model. The model and the
testbench are written from :doc:`interface` alone. Every expected value comes
from the model, from the testbench's own unit models, or from an independent
implementation such as OpenSSL, and never from the design. Internal invariants
are checked by concurrent assertions in bound checker modules (``dv/checkers``),
which run in every test.

Reference model
---------------

The model (``dv/model/gzws_ref_model.sv``, package ``gzws_ref_model``) is a
behavioral interpreter of the decoded instruction format, the opcode tables and
the reconvergence-stack rules of :doc:`interface`. It runs every launch of a
kernel before the simulation starts. Warps run in launch order, each up to a
barrier or its end, and a barrier opens when its arrived and completed warps
make up the workgroup. Memory is shared by all warps, so a kernel must not let
warps communicate through memory except across a barrier.

For each launch the model produces:

* the issue trace, a list of (pc, active mask) for every executed instruction,
  CTRL instructions included,
* every execution-unit instruction with its sub-warps in dispatch order, each
  with ``lane_valid``, ``lane_row`` and the three operand vectors,
* the PCs to which the fetch stream may be redirected, in order,
* whether the warp traps, with the trap cause and PC,
* the final memory.

Registers that no launch beat writes are unknown. An active thread that reads
an unknown register is a kernel bug, and the model reports it and fails the
test before the simulation starts.

Testbench
---------

The top module is ``tb_gzws_top``. Its classes are in ``dv/tb/gzws_tb_pkg.sv``.
Inputs are driven shortly after the rising edge, and every handshake is
sampled at the falling edge, so a transfer seen there completes at the next
rising edge.

.. list-table::
   :header-rows: 1

   * - Component
     - Behavior
   * - kernel loader
     - reads the kernel format below and fills the model's program, launches and
       memory
   * - fetch model
     - one stream per warp, driven by START, REDIRECT and STOP, one instruction per
       credit with random latency, at most one instruction per cycle; past the end
       of the program it presents an illegal CTRL opcode
   * - launch driver
     - header then register beats (one per register and row) with valid held until
       ready and random gaps; the first header of a workgroup index waits until
       the previous use of that index has completed
   * - unit models
     - ALU, MUL, SFU and LSU with random latency, random ``dispatch_ready`` and random
       withholding of ready records; the LSU model has its own memory and performs
       each access when it takes the sub-warp; with ``duplicate_last_record`` a unit
       presents a copy of a warp's last record in the cycle after the block takes
       the original; the launch driver presents no new header until the copy
       is taken, and a START for the copy's warp before then fails the test
   * - APB driver
     - setup and access phases, waits for ``apb_pready``
   * - watchdog
     - fails the test when the launches have not all completed within
       ``max_cycles``
   * - wait bounds
     - with ``warp_wait_limit`` set, fails the test when a started warp that
       still owes sub-warps goes that many cycles without a dispatch; with
       ``launch_beat_wait_limit`` set, fails it when a register beat waits that
       many cycles for ``launch_ready``
   * - bound probes
     - ``gzws_collector_latency_checker`` measures every sub-warp from its
       allocation to the first cycle it is complete and prints the median, the
       99th percentile and the longest at the end of every test;
       ``gzws_top_load_checker`` counts the cycles that take a writing record
       over the span from the first to the last; ``gzws_scheduler_group_checker``
       counts group moves, moves off a stalled group, picks of overdue warps,
       picks outside the priority set and cycles without a pick while a warp
       had credits and queue space, and prints ``FIGURE group_wait=W
       limit=64``; ``gzws_scheduler_bound_checker`` fails the test when a ready
       warp waits past the scheduler's wait bound and prints ``FIGURE
       sched_wait=W bound=X`` (`Formal proofs`_)

The checkers in the testbench are:

* every dispatched sub-warp is matched to the oldest outstanding expected
  instance of its warp and pc with the same ``lane_valid`` and ``lane_row``, and
  its unit, opcode, immediate, tag and operand values are compared, so each
  active thread is seen exactly once per instruction,
* LSU sub-warps of one warp arrive in program order,
* the dispatch payload is stable until ``dispatch_ready``,
* no unit holds more outstanding sub-warps than its limit,
* START carries the launch PC, every REDIRECT goes to a PC the model reaches
  by a control-flow change, no credit exceeds the buffer depth and no credit
  and command of one warp share a cycle,
* ``done`` carries the launch's workgroup and the model's trapped flag, comes
  after the last record of the warp and only once every expected sub-warp has
  been dispatched,
* at the end, every memory word the model holds is compared with the LSU
  memory, the error bits, trap record and ``irq`` are read over APB and
  compared, and ``SUBWARPS`` must equal the number of sub-warps the model issues,
* every ready and valid output is low while ``rst_n`` is low,
* when last records are repeated, at least one repeated record writes a
  register, and ``RECORD_IDLE_WARP`` is the only error bit set at the end,
* with ``min_dispatch_after_stop`` set, at least that many sub-warps are
  dispatched after their warp's STOP command.

The testbench judges records only as :doc:`interface` states them at the
ports. It makes no assumption about when the block takes a record or writes
its lanes, so the write slots of variant C need no change to it. A record
counts as outstanding from dispatch until the block takes it. ``done`` must
not come while a record of its warp is still untaken, and a repeated record
is taken when nothing of its warp is left to be taken, which is the case the
``RECORD_IDLE_WARP`` rule covers. The end of each kernel run prints the
longest wait of a warp for a dispatch, the longest register-beat wait and the
number of sub-warps dispatched after their warp's STOP.

A sub-warp dispatched after its warp's STOP was inside the block (former,
collector or dispatch register) when the warp's last EXIT issued, because
STOP follows that EXIT. This is how the testbench shows at the ports that a
warp exited with sub-warps still in flight.

Slots are assigned by the block. The testbench maps a slot to a launch at the
START command, in launch order.

End of a run
~~~~~~~~~~~~

After the testbench has printed ``PASS`` or ``FAIL:``, the probes print their
figures and make the checks that the kernel asks for in their final blocks.
Every figure is printed and every check is made whatever failed first. A
failed probe check prints a line ``ERROR at the end of the run:`` with the
check and its figure after its ``FIGURE`` line. The testbench's own checks at
the end of a kernel (``SUBWARPS``, the dispatched count, the issue-rate and
slot-use targets, ``min_dispatch_after_stop`` and the repeated records) print
an ``ERROR`` line each, also when the run has already printed the 20 error
lines that the log allows. A run in which the test or a check failed ends with
``%Fatal: ... test NAME seed N failed`` and a non-zero exit status, so a
failing run names every failed check, one line each.

Every testbench and probe with a final block counts itself in the package
``gzws_run_end_pkg`` when the run starts and closes there at the end of its
final block, and only the last to close calls ``$fatal``. Because ``$fatal``
exits at once, a call from an earlier final block, or from the testbench
before its ``$finish``, would keep the final blocks still to run from
printing. The operand unit testbench, whose collectors carry the same probe,
ends its runs in the same way. A probe added with a final block must take
part as well.

Kernel format
-------------

Kernels are kept in ``dv/tests/cases`` as ``NAME.s``. A file holds one
instruction or directive per line. ``#`` starts a comment, and whitespace and
commas separate operands. A label is ``name:`` at the start of a line, alone
or before an instruction, and can be used as a target or an rpc. PCs are
instruction indices counted from 0 in file order, and directives take no PC.
Registers are written ``r0`` and up (below ``NUM_REGS``). Immediates are
decimal, possibly negative, or hexadecimal with ``0x``.

A line ``.include PATH`` is replaced by the lines of the file PATH, which is
relative to ``dv/tests/cases`` (for example ``.include common/alu_stream.s``).
The directive must be the only thing on its line. The included lines are read
as if they were written in its place, so their instructions take the next PCs,
and their labels and directives belong to the kernel. An included file can
include others, up to eight files deep. A label may be defined only once in a
kernel and the files it includes. Errors give the file and line in which they
occur. The files that kernels share are kept in ``dv/tests/cases/common`` and
are not kernels themselves.

.. list-table:: Instruction forms (*d* destination, *a*, *b*, *c* sources 0 to 2)
   :header-rows: 1

   * - Form
     - Mnemonics
   * - ``op d, a, b``
     - ``add sub and or xor shl shr sra rotl rotr seq sne slt sltu andn``,
       ``mullo mulhu mulhs``
   * - ``op d, a``
     - ``not mov clz popc brev bswap``
   * - ``op d, a, imm``
     - ``addi subi andi ori xori shli shri srai rotli rotri seqi snei slti sltui``
   * - ``op d, a, b, c``
     - ``sel add3 xor3 maj choose mad``
   * - ``movi d, imm`` and ``tid d``
     - immediate and thread index
   * - ``op a, b, target, rpc``
     - ``beq bne blt bge bltu bgeu``
   * - ``op a, imm, target, rpc``
     - ``beqi bnei blti bgei bltui bgeui``
   * - ``lw d, a, imm`` and ``sw b, a, imm``
     - load from and store to byte address *a* + *imm* (for ``sw``, source 0 is
       *a* and source 1 is *b*)
   * - ``nop``, ``jmp target``, ``exit``, ``bar``
     - CTRL
   * - ``raw unit=U op=OP [d=N] [a=N] [b=N] [c=N] [imm=V] [branch=1] [target=L] [rpc=L]``
     - any encoding, for illegal units and opcodes

A destination written as ``-`` clears ``dst_valid``. An rpc may be ``none``
(the all-ones PC). Fields that a form does not name are zero, and ``src_valid``
has a bit set only for each source the form names.

.. list-table:: Directives
   :header-rows: 1

   * - Directive
     - Meaning
   * - ``.warps N``
     - launches (default 1), launch *i* being the *i*-th header presented
   * - ``.resident_warps N``
     - N launches, or ``NUM_WARPS`` where the build holds fewer warps. Where a
       kernel gives this and ``.warps``, the later line sets the count
   * - ``.threads N``
     - threads per launch (default ``WARP_WIDTH``)
   * - ``.threads_list N0 N1 ...``
     - threads of each launch in turn
   * - ``.wgsize N``
     - warps per workgroup (default: all launches); the workgroup index is the launch
       index divided by N, modulo ``NUM_WARPS``
   * - ``.entry label``
     - start PC (default 0)
   * - ``.init rN KIND``
     - initial value of rN in every thread, with KIND ``tid``, ``gtid`` (launch index
       x ``WARP_WIDTH`` + tid), ``warp`` (launch index), ``lane``, ``row``, a constant or
       ``rand`` (per thread, from the seed)
   * - ``.mem ADDR V0 V1 ...``
     - initial memory words from byte address ADDR
   * - ``.include PATH``
     - the lines of the file PATH, relative to ``dv/tests/cases``
   * - ``.memfile PATH ADDR``
     - initial memory from a file of hexadecimal words, one per line, PATH relative
       to the repository root
   * - ``.check_mem ADDR COUNT``
     - names a region that is compared and logged separately (every word the model
       holds is compared in any case)
   * - ``.expect_digest PATH ADDR``
     - compares memory from ADDR with the hexadecimal words in PATH, which come
       from an independent implementation
   * - ``.max_cycles N``
     - watchdog limit
   * - ``.knob NAME VALUE``
     - sets a testbench knob; a plusarg ``+NAME=VALUE`` overrides it

.. list-table:: Knobs
   :header-rows: 1

   * - Knob
     - Default
     - Meaning
   * - ``fetch_latency_min``, ``fetch_latency_max``
     - 1, 4
     - cycles from a credit, START or REDIRECT to the instruction
   * - ``alu_latency_min``, ``alu_latency_max`` (also ``mul_``, ``sfu_``, ``lsu_``)
     - 1, 6
     - cycles from taking a sub-warp to presenting its record
   * - ``dispatch_stall``
     - 20
     - percent of cycles in which each unit holds ``dispatch_ready`` low
   * - ``writeback_stall``
     - 20
     - percent of cycles in which a unit withholds a ready record
   * - ``sfu_interval``
     - 1
     - the SFU takes at most one sub-warp every N cycles
   * - ``launch_order``
     - ``sequential``
     - ``interleave`` puts the first header of the next workgroup (with its
       register beats) inside a partly launched workgroup; the block must drop it
       and set ``LAUNCH_INTERLEAVED``, and the header is presented again in turn
   * - ``reset_at``
     - none
     - asserts ``rst_n`` for three cycles this many cycles after the first launch,
       resets every model and runs the kernel again from the start, with the
       first launch header and an APB read of ``ID`` presented in the first
       cycle after the reset; the header must be held for that cycle and taken
       in the next
   * - ``target_issue_rate``, ``target_slot_use``
     - none
     - prints the measured figure against the target and fails the test when
       the figure is below it
   * - ``max_cycles``
     - 200000
     - watchdog limit
   * - ``warp_wait_limit``
     - none
     - cycles a started warp that owes sub-warps may go without a dispatch
   * - ``launch_beat_wait_limit``
     - none
     - cycles a register beat may wait for ``launch_ready``
   * - ``duplicate_last_record``
     - 0
     - 1 repeats the last record of every warp once, and ``RECORD_IDLE_WARP``
       is then expected
   * - ``min_dispatch_after_stop``
     - 0
     - sub-warps that must be dispatched after their warp's STOP
   * - ``check_issue_rate``
     - none
     - another name for ``target_issue_rate``, which takes precedence when
       both are set
   * - ``check_collect_median``, ``check_collect_p99``
     - none
     - the collect-latency probe prints ``FIGURE collect_median=X target=N``
       (likewise ``collect_p99``) with ``MET`` or ``MISSED``, and fails the
       test when a checked figure is above the value
   * - ``check_group_wait``
     - none
     - the fetch-group probe prints ``FIGURE group_wait_check=W target=N``
       with ``MET`` or ``MISSED``, W being the longest wait of a warp from
       ready outside the active group to its pick, and fails the test when W
       is above N or no such wait occurred
   * - ``min_stopped_group_moves``
     - none
     - fails the test when the active group moved fewer times than this off
       a group with a stopped or trapped member that was still draining
       (``FIGURE stopped_group_moves``)
   * - ``max_busy_group_moves``
     - none
     - fails the test when the active group moved more times than this while
       a live member was neither waiting on a long-latency result, at a
       barrier nor stopped (``FIGURE busy_group_moves``, with the clock of the
       first such move)

A figure is the ``SUBWARPS`` register, read over APB at the end, divided by the
cycles from the first to the last dispatch. Every kernel run prints it to four
places in a line ``N sub-warps in M cycles from the first dispatch to the
last, R a cycle``, and a kernel with a target also prints
``FIGURE issue_rate=X target=Y MET`` (or ``MISSED``, likewise ``slot_use``) to
three places and fails when the figure is below the target. A figure of
0.8996 is printed as 0.900 and ``MISSED``. A target that the RTL misses stands
as a known failure in ``dv/tests/known_failing.list`` with its figure. The
collect-latency and fetch-group probes read their knobs from the kernel and
from the files the kernel includes, as the kernel loader does.

Issue-loss probe
~~~~~~~~~~~~~~~~

``gzws_top_issue_loss_checker`` is bound into ``gzws_top`` and, in a kernel
that sets ``target_issue_rate``, charges every cycle without a sub-warp
written into a collector to exactly one cause, over the window from the first
to the last such write. A cycle in which the former offers nothing is charged
to the scheduler four cycles earlier (pick, issue, former queue, working
register, output register), when no unit instruction can have been picked. It
goes to the first that applies of: a control instruction picked, the former
queue full, and otherwise the state of the warp nearest to a pick, in the
order unit credits, another warp's reservation, the two-cycle rule, the
scoreboard, an empty instruction buffer, and a pending branch, pop, redirect
or barrier. A warp whose conditions hold but whose registered eligibility has
not yet caught up keeps its cause of the cycle before. A cycle in which the
former offers a sub-warp that no collector takes is charged to a complete
collector waiting for its dispatch queue, or else to the oldest collector, by
the read that was refused in the cycle before: lost to a write, to an urgent
read, or to an older read. The causes are printed as
``FIGURE issue_loss_CAUSE=N`` and sum to the lost cycles. The probe also
prints the rate over the cycles with at least eight live warps, the fetch-port
count (instructions presented, taken into the buffer and flushed from it), the
mean number of warps in each state in cycles without a pick, and the
collector-cycles spent waiting by cause.

Before fetch credits were held behind unresolved control flow and launch
beats were written lane by lane, the probe charged 1452 of 24956 cycles of the
one-row run of build R and 1750 of 17958 cycles of the scattered run of build
C, at issue rates of 0.942 and 0.903 (RTL of commit e7a3923), against 880 and
837 lost cycles and rates of 0.964 and 0.951 with those changes.

The table gives the breakdown with the changes, from the ``make test`` runs
of the kernels at their listed seeds (full masks 28, one-row 29) and from
``scripts/run_test.sh`` runs at seed 32 for the scattered masks and for build
``c4``. It has not been measured on the current RTL.

.. csv-table:: Lost cycles by cause (RTL of commit 0f82261)
   :header-rows: 1

   "Build, kernel", Window, Lost, Two-cycle rule, Scoreboard, Buffer empty, Branch or pop, Other scheduler, Collectors, With fewer than 8 live warps, Rate with 8 or more live warps
   "R, full", 32595, 19, 0, 15, 2, 0, 0, 2 (dispatch queue full), 18, 1.000
   "R, one-row", 24384, 880, 499, 138, 69, 17, "19 (15 control, 4 credits)", 138 (urgent read), 322, 0.976
   "C, full", 32597, 21, 0, 15, 6, 0, 0, 0, 21, 1.000
   "C, one-row", 24310, 806, 570, 169, 35, 10, "22 (15 control, 7 credits)", 0, 219, 0.975
   "C, scattered", 17045, 837, 501, 217, 48, 26, "45 (30 control, 15 credits)", 0, 496, 0.977
   "``c4``, scattered", 17540, 1332, 489, 259, 150, 69, 25 (control), 340 (urgent read), 989, 0.976

Over these runs the fetch port flushed 554 instructions in the one-row run of
build R and 382 in the scattered run of build C. These are fetches past a
branch that reached the buffer only after the entry before it had issued
(:doc:`design`, section Fetch credits). On build C with scattered masks eight
warps are live after 965 cycles. The launch port sets the pace of that ramp,
because it takes one beat every other cycle (45 beats per warp). Most of the
remaining loss on the scattered runs falls in the ramp and in the tail, where
the first warps launched have finished, and with eight or more live warps
every run reaches 0.975 or more. At four collectors the oldest collector is
held by urgent reads in 2 % of the cycles.

Tests
-----

A test is selected by ``+test=NAME`` and seeded by ``+seed=N``, which feeds every
random choice in the testbench. Every test ends with the line ``PASS``, or with
``FAIL:`` and the first error, and the run then ends as described in
`End of a run`_.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``kernel``
     - runs ``+kernel=dv/tests/cases/NAME.s`` against the model
   * - ``basic``, ``branchy``
     - small built-in kernels (partial warps, a divergent loop, a barrier with a
       store read by another warp after it)
   * - ``err_dead_warp``
     - an instruction for a warp never started is dropped and sets
       ``FETCH_DEAD_WARP``
   * - ``err_no_entry``
     - with the LSU stalled and both buffer entries full, an instruction without a
       credit is dropped and sets ``FETCH_NO_ENTRY``, and the kernel then completes
   * - ``err_idle_record``
     - a record for an idle warp is taken, dropped and sets ``RECORD_IDLE_WARP``
   * - ``err_bad_header``
     - size 0, size above ``NUM_WARPS``, thread count 0, thread count above
       ``WARP_WIDTH`` and a size differing from the workgroup in use
   * - ``err_group_full``
     - a header for a workgroup whose warps are all running
   * - ``err_beat_order``
     - a register beat with no launch open, and a header in place of a register beat
   * - ``err_interleaved``
     - the ``interleave`` launch order
   * - ``csr_basic``
     - ``ID``, reset values, ``pslverr`` on an unmapped address, ``IRQ_ENABLE``
   * - ``csr_counters``
     - ``SUBWARPS`` against the model and its clear on write, ``WARP_LIVE``,
       ``IDLE_CYCLES``
   * - ``csr_trap``
     - trap record, overflow bit, clearing, and ``irq`` masked by ``IRQ_ENABLE``
   * - ``reset_alone``
     - transfers offered during reset are not taken, then a kernel runs
   * - ``reset_first_cycle``
     - a launch beat and an APB read presented in the first cycle after reset; the
       beat must be held one cycle and then taken
   * - ``reset_traffic``
     - a reset in mid-kernel, then the kernel runs again and must complete
       correctly, with a launch beat and an APB read in the first cycle after
       the reset
   * - ``nest_full``
     - two full warps nest to exactly ``STACK_DEPTH`` entries, one thread leaving
       at each level, then unwind join by join
   * - ``stack_overflow``
     - 32 threads diverge with both paths pushed at every branch until the stack
       overflows, and the trap record must match the model
   * - ``barrier_exited``
     - two workgroups of eight warps (four where ``NUM_WARPS`` is below 8) whose
       upper halves exit before the first barrier, a second barrier after the
       odd threads of warp 1 have exited, and each staying warp reading its
       partner's slow stores after each barrier

The built-in kernels are written out by the testbench from its own sizes, so
they run at every build. Thread counts and the address stride
of a warp follow ``WARP_WIDTH``, the overflow kernel has ``STACK_DEPTH`` / 2 + 1
branches (at least ten), ``nest_full`` has ``STACK_DEPTH`` - 1, and every
built-in kernel keeps to registers ``r0`` to ``r15``.

Each protocol-error test checks that the transfer is dropped, that exactly the
expected ``ERROR`` bit is set, that ``irq`` is raised, and that writing the bit
with one clears it and lowers ``irq``.

``dv/tests/tests.list`` holds the built-in tests with their seeds, one
``name seed`` per line, and ``dv/tests/kernels.list`` one kernel name and seed
per line. A third field names the build, ``r`` by default, ``c`` for build C,
``two`` for the two-build testbench (see `Build and run`_), or a test build of
``dv/tests/builds.list``. A test build is a shipped build
with some of its parameters replaced: ``c4`` is build C with four collectors and
``g1`` is build C with fetch groups of one warp. Its binary is
``build/sim/top-BASE-NAME``, compiled only when an entry names the build. The
key of an entry is its name, then ``-SEED`` when the name is listed more than
once on one build, then ``-BUILD`` on every build but R. Every built-in test
and every kernel is listed once for build R and once for build C, except the
kernels about fetch groups (``perf_group_move`` and the ``sched_`` kernels
other than ``sched_ctrl_full_queue``), which need more than one group and run
on build C and its test builds. The runs on test builds are left out of the
coverage merge of ``make coverage``, whose figures are those of the shipped
builds, and so are the runs on build ``two``. Tests expected to fail are listed with a reason in
``dv/tests/known_failing.list``.

Kernels
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Kernel
     - Purpose
   * - ``alu_opcodes``, ``unit_opcodes``, ``branch_conditions``
     - every ALU, MUL, SFU and LSU opcode and every branch condition
   * - ``raw_chains``, ``war_waw``
     - read-after-write chains, and writes right after reads of the same
       register
   * - ``nodest_before_branch``
     - destination-less ALU results just before a branch (DR7)
   * - ``if_else``, ``uniform_in_divergent``
     - divergence, and uniform branches inside a divergent path
   * - ``nest_full_stack``, ``nest_overflow``
     - nesting to exactly ``STACK_DEPTH`` entries, and one push past it
   * - ``loop_divergent_exit``
     - threads leaving a loop in different iterations (DR3)
   * - ``held_credit_return``
     - one warp leaves both fetch credits held behind each of 160 uniform
       not-taken branches while fifteen one-row warps issue in nearly every
       cycle; ``gzws_ibuf_checker`` requires each held credit of a warp whose
       control flow has resolved to be granted within ``NUM_WARPS`` cycles
       (``a_release_within_turn``) and a credit to be presented in every cycle
       that owes one
   * - ``base_reconverge``
     - reconvergence to the base entry, then a PC equal to the old rpc (DR15)
   * - ``exit_in_flight``, ``relaunch``
     - exit with sub-warps still in flight (at least one sub-warp must be
       dispatched after its warp's STOP), and relaunch into a slot after an
       exit and after a trap with an instruction still in the fetch model (DR8)
   * - ``store_load_conflict``
     - a store and a later load of one address with the store's reads delayed
       by bank conflicts (DR4)
   * - ``quarter_warps``
     - warps of 16 of 64 threads and early exits
   * - ``launch_interleave``, ``barrier_half_exited``
     - interleaved workgroup headers (DR9, DR16), and a barrier after half the
       workgroup has exited, with stores read by other warps after it (DR5)
   * - ``credit_exhaust``
     - ALU credits exhausted with dispatch stalled (DR1)
   * - ``sfu_starvation``
     - a full warp (*k* = 4) among fifteen one-row warps on an SFU that takes
       a sub-warp every three cycles and answers after 120, so about 40
       sub-warps would be in flight against 32 credits; credits return one at
       a time and the one-row warps take each of them, and ``warp_wait_limit``
       (1000 cycles) fails the run if the full warp is never served (DR18)
   * - ``single_thread``
     - sub-warps with one active thread, from one-thread launches and from
       full warps narrowed to thread 37, on every unit
   * - ``read_meets_write``
     - three-source reads with no dependence on the banks that other warps
       write back into on three units in every cycle they can
   * - ``same_cycle_writes``
     - threads 0, 1 and 16 write ``r8`` in two sub-warps 32 times, from the
       ALU at latency 1 to 3 and from the MUL at 20 to 40, among full warps
       that keep the writeback ports busy, each write followed by readers of
       ``r8``; 24 launches share the 16 slots, so a slot is reused after the
       case and its new warp writes ``r8`` first (DR20)
   * - ``raw_held_lane``
     - read-after-write chains on a packed sub-warp whose lanes sit in four
       banks, while other warps load the same banks with three-source reads
       and writes, so a read can reach its wait bound and hold back one lane's
       write; every lane of the dependent instruction must read the new value
   * - ``lane_banks``
     - packed sub-warps (row equal to lane modulo four, plus two more rows in
       every even lane) whose lanes read one register from different banks,
       among full warps writing into those banks
   * - ``duplicate_last_record``
     - the last record of each of 24 warps is presented twice, the copy in
       the cycle after the original is taken, with relaunches into the freed
       slots; ``RECORD_IDLE_WARP`` is expected and every result must hold
       (DR22)
   * - ``relaunch_traffic``
     - 28 launches of twelve initial registers each into 16 slots while the
       running warps write back from the ALU, MUL and SFU in every cycle they
       can; a register beat may wait at most 64 cycles (DR24)
   * - ``random_dense``, ``random_mixed``, ``random_slow_units``, ``random_reset``
     - random code on fixed seeds, dense bank traffic, slow units, reset
   * - ``random_sixteen``
     - random code over every unit with nested divergence and loops on
       registers ``r0`` to ``r15``, in eight launches of 1, 16, 7, 20, 32 and
       then ``WARP_WIDTH`` threads, so it runs at every size of the sweep
   * - ``perf_issue_full``, ``perf_issue_row``, ``perf_slot_use``
     - the three performance figures of the specification
   * - ``perf_issue_scattered``
     - the issue rate with quarter-full warps, one thread per lane column in
       a hashed row
   * - ``perf_issue_scattered_check``
     - ``perf_issue_scattered`` on further seeds
   * - ``perf_seeds_full``, ``perf_seeds_row``, ``perf_seeds_scattered``
     - ``perf_issue_full``, ``perf_issue_row`` and ``perf_issue_scattered``
       with the collect-latency median checked against 2 as well, for the
       seed sets below
   * - ``perf_collect_latency``
     - the collect latency on the issue-rate stream with every other
       instruction destination-less, so writing records are taken on about
       half of the cycles
   * - ``perf_group_move``
     - warps 0 to 3 loop on slow loads read by the next instruction while
       warps 4 to 15 run the dependency-free stream, so the active fetch group
       must move
   * - ``sched_overdue_in_place``
     - build C, three seeds: four full warps of the first fetch group keep a
       request in every cycle on ALU and MUL work without loads, with the
       former queue mostly full, while warp 4 of the next group runs
       dependency-free ALU instructions and goes overdue at each of them. It
       must be picked in place (``check_group_wait`` 96, which is
       ``GROUP_WAIT_LIMIT`` plus 32) and the group must not move off its busy
       members (``max_busy_group_moves`` 0)
   * - ``sched_overdue_sfu``
     - build C, three seeds: the same shape, with three of every eight
       instructions of the group on an SFU that takes a sub-warp every three
       cycles and answers after 120, so its 32 credits run out, while warp 4,
       a full warp (four credits an instruction) outside the group, runs
       mostly SFU instructions. Overdue and short of credits, it must reserve
       the SFU and be picked within ``check_group_wait`` 128 (twice
       ``GROUP_WAIT_LIMIT``), with ``warp_wait_limit`` 1000 and no move of the
       busy group (DR27)
   * - ``sched_ctrl_full_queue``
     - both builds, two seeds: 28 one-row launches in 16 slots. A quarter run
       the dependency-free ALU stream, half loop on eighteen NOP and JMP
       instructions for each ALU branch, and a quarter exit after four
       control instructions, while every unit refuses dispatch in 85 % of
       cycles, so the collectors fill and the former queue is often full. The
       ALU warps must keep their turns (``warp_wait_limit`` 2000) under the
       scheduler's wait checker (DR26)
   * - ``sched_group_fallback``
     - build C and test build ``g1``, two seeds each: warp 0 alone holds the
       active group (warps 1 to 3 exit at once) and runs the stream longest,
       while twelve one-row warps run it from outside the group, with one
       initial register so that the launches are short and a fetch latency
       of one cycle. Every outside warp must be picked within 32
       cycles of becoming ready (``check_group_wait`` 32, half of
       ``GROUP_WAIT_LIMIT``), so the fallback level must serve them all in
       turn (DR30)
   * - ``sched_trap_drain``
     - build C, three seeds: warp 0 issues four loads of 400 to 450 cycles and
       traps on an illegal instruction while warps 1 to 3 of its group wait on
       their own loads. Warps 4 to 7 of the next group wait about 90 cycles
       on a multiply and then run one-row ALU work, with no store, that ends
       before those loads return. The active group must move off warp 0's
       group while warp 0 drains (``min_stopped_group_moves`` 1) (DR31)
   * - ``sm3_hash``
     - every thread hashes its own message of one to four blocks with SM3, with
       padding, so the block loop diverges

A draining warp that holds its group in place does not make the warps of
other groups wait, because the pick falls back to every request in a cycle
in which the priority set has none. ``sched_trap_drain`` therefore checks
that the group moves, not how long the outside warps wait.

The SM3 kernel follows the SM3 algorithm introduction (sections 2 and 3) and
GB/T 32905-2016. ``scripts/gen_sm3_fixtures.sh`` writes the messages, their
lengths and the expected digests into ``dv/tests/fixtures``. The digests come
from ``openssl dgst -sm3``. Lengths sit at byte address 0x1000, messages at
0x10000, per-thread scratch at 0x20000 and digests at 0x40000.

The performance and random kernels take their common lines from the files
below. Each kernel keeps its own masks, loads, loop counts and figures.

.. list-table::
   :header-rows: 1

   * - File in ``dv/tests/cases/common``
     - Content
     - Included by
   * - ``perf_warps.s``
     - 16 warps, random values in ``r1`` to ``r7``, no dispatch or writeback
       stalls
     - every ``perf_`` kernel
   * - ``alu_spread.s``
     - copies of the random values into ``r8`` to ``r29``
     - ``perf_issue_full``, ``perf_issue_scattered``, ``perf_collect_latency``,
       ``perf_group_move``
   * - ``alu_stream.s``
     - the loop body of 28 dependency-free two-source ALU instructions, from
       label ``stream``, into ``r32`` to ``r59``
     - ``perf_issue_full``, ``perf_issue_scattered``, ``perf_group_move``
   * - ``random_warps.s``
     - random values in ``r1`` to ``r16`` and the per-thread memory pointers
       ``r60`` and ``r61``
     - every ``random_`` kernel

``perf_issue_row`` runs its own stream of the same kind on other registers,
and ``perf_collect_latency`` its own copy of ``alu_stream.s`` with every other
destination removed. ``perf_issue_full``, ``perf_issue_row``,
``perf_issue_scattered`` and ``perf_collect_latency``, and the kernels that
include them, follow ``perf_warps.s`` with ``.resident_warps 16``, so they
launch 16 warps at the shipped builds and as many as the build holds at a
sweep point with fewer.

Corner cases and reset
~~~~~~~~~~~~~~~~~~~~~~

The corner cases of the specification and its reset rules are covered by the
tests below, each of which runs on both builds.

.. list-table::
   :header-rows: 1

   * - Case
     - Tests
     - Shown by
   * - a sub-warp with one active thread in variant C
     - ``single_thread``, ``nest_full_stack``, ``quarter_warps``
     - ``c_single_lane_subwarp``, and ``c_single_thread`` of the former proof
   * - a read and a writeback on one bank in one cycle
     - ``read_meets_write``, ``store_load_conflict``
     - ``c_read_meets_write``, ``c_write_beats_read``,
       ``c_bound_read_beats_write``
   * - a warp exiting while its sub-warps sit in collectors
     - ``exit_in_flight``
     - ``min_dispatch_after_stop`` at the ports,
       ``c_done_after_exit_in_collectors``
   * - nesting to full stack depth
     - ``nest_full_stack``, and ``nest_overflow`` one entry past it
     - ``min_stack_depth`` in the model, ``c_stack_full``
   * - a barrier after half the workgroup has exited
     - ``barrier_half_exited``
     - ``c_barrier_counts_exited``, ``c_barrier_wait_undrained``
   * - reset alone
     - ``reset_alone``
     - transfers offered in reset are not taken
   * - reset in mid-traffic
     - ``reset_traffic``, ``random_reset``
     - the kernel runs again from the start and its results are checked
   * - an access in the first cycle after reset
     - ``reset_first_cycle`` (block idle), ``reset_traffic`` and
       ``random_reset`` (in mid-traffic)
     - the launch beat is held one cycle and then taken, and the APB read
       returns ``ID``

The block has one reset, so a reset alone is a reset of the whole block. The
upper half of each workgroup in ``barrier_half_exited`` exits before the first
barrier. Whether those warps complete before or after the lower half arrives
depends on the store latencies, but by the second barrier they have completed,
so that barrier counts exits that happened before any warp arrived.

The cover points named in the table are merged over the runs of both shipped
builds by ``make coverage`` (`Cover points`_).

Unit testbenches
----------------

The scoreboard, the reconvergence unit and the operand path have testbenches
of their own in ``dv/units``. Each drives the ports of its unit, keeps its own
model of the unit's rules, and ends with its pass and fail counts.
``make test`` runs the three on build R, and the operand testbench on build C
as well (``operand_c``).

.. list-table::
   :header-rows: 1

   * - Test key
     - Unit
     - Cases
   * - ``scoreboard``
     - ``gzws_scoreboard``
     - RAW, WAW and WAR blocking, a release arriving with its reader at the head,
       outstanding and owed record counts, long-latency waits, the clear at
       launch, random traffic and reset in mid-traffic
   * - ``reconv``
     - ``gzws_reconv`` with its stack, barrier, merge and report modules
     - nesting to ``STACK_DEPTH`` and the overflow trap, threads leaving a
       loop in different iterations, uniform branches inside divergent paths,
       exits on one path and while sub-warps drain, a return to the base entry
       followed by the old rpc, JMP and illegal instructions, a barrier after
       half the workgroup has exited, relaunch, random programs with barriers
       on fixed seeds, and reset in mid-traffic
   * - ``operand``, ``operand_c``
     - ``gzws_operand`` with its collectors, bank arbiter and register file
     - conflict-free, shared and same-bank reads, three sources, a refill in
       the cycle of the last return, a write on a read's bank below and at the
       read wait bound, random traffic with partial lanes and backpressure,
       reset in mid-traffic with a sub-warp offered in the first cycle after
       it, and the collect-latency and sub-warp-rate figures

Coverage
--------

The testbench binaries carry line, branch and cover-point coverage, so
``make coverage`` after ``make test`` reads the data of the runs that
``make test`` made and runs nothing again. It merges the data of every unit testbench and
every top-level run of builds R and C (the test builds ``c4`` and ``g1`` are
left out) and prints ``FIGURE coverage_lines``, ``FIGURE coverage_branches``
and ``FIGURE cover_points`` with ``MET`` or ``MISSED``. The target is 90 % of
lines and branches and every cover point hit. The measured figures are given
in the README.

Verilator gives a line point to each block of procedural statements and a
branch point to each if, else, case and ?: arm. A continuous assignment has no
line point, and only its ?: arms are counted as branches, so most of the
continuous assignments of the RTL are not measured by the line and branch
figures. A point is counted once per source position and module, whatever the
instance or build. Expression, toggle and FSM coverage are not collected, and a
generate branch that neither shipped build elaborates has no points. The
exclusions, each with its reason, are in ``dv/coverage/exclusions``.

The report has a row for each ``.sv`` file of the two file lists and for each
header in ``rtl/``, and it fails when a file with line or branch points has no
row, so the rows add up to the total. A header has points only in its
functions, and they count once in every RTL module that includes it. The bound
checkers include the bank headers too, and their copies are left out with the
rest of the checker code. The headers of sizes and records have no points. A
module includes only the bank functions it calls (:doc:`design`, Parameters),
so it holds no copy of a function that no test can reach.

Cover points
~~~~~~~~~~~~

The test plan's cover points are ``cover property`` statements in the bound
checkers, each clocked and disabled in reset. ``make coverage`` lists each
point with its count, summed over instances and runs, and the first runs that
hit it. The count is the number of cycles in which the condition held. The
points that were missed are listed before the figure. The last column of the
table names the tests meant to reach each point, and the report names the runs
that did.

.. list-table::
   :header-rows: 1
   :widths: 24 18 36 22

   * - Name
     - Checker
     - What it shows
     - Aimed at by
   * - ``c_read_meets_write``
     - ``gzws_operand_checker``
     - a collector read is pending on a bank that a writeback writes in the
       same cycle
     - ``store_load_conflict``, ``operand``
   * - ``c_read_wait_bound``
     - ``gzws_operand_checker``
     - a read has waited ``READ_WAIT_MAX`` cycles and is marked urgent
     - ``store_load_conflict``, ``operand``
   * - ``c_urgent_read_holds_write``
     - ``gzws_write_slots_checker``
     - a write held in a slot waits because an urgent read holds its bank
     - ``raw_held_lane``
   * - ``c_record_held_slots_full``
     - ``gzws_writeback_checker``
     - a record waits on its port because a slot queue it needs is full
     - none in particular
   * - ``c_retire_same_cycle_completions``
     - ``gzws_writeback_checker``
     - two records of one port complete in the same cycle and retire one
       after the other (DR20)
     - ``same_cycle_writes``
   * - ``c_launch_write_overdue``
     - ``gzws_write_slots_checker``
     - a launch register write goes ahead of slot writes after waiting
       ``LAUNCH_WAIT_LIMIT`` cycles (DR24)
     - ``relaunch_traffic``
   * - ``c_credit_held``
     - ``gzws_ibuf_checker``
     - a warp holds a fetch credit behind unresolved control flow
     - ``perf_issue_row``, ``branchy``, ``relaunch_traffic``
   * - ``c_credit_released``
     - ``gzws_ibuf_checker``
     - a held credit is returned after the warp resumes without a command
     - ``perf_issue_row``, ``branchy``, ``relaunch_traffic``,
       ``held_credit_return``
   * - ``c_refill_on_last_return``
     - ``gzws_collector_checker``
     - a collector is taken and refilled in the cycle its last words return
       (DR23)
     - ``operand``
   * - ``c_bound_read_beats_write``
     - ``gzws_operand_checker``
     - a read that has lost ``READ_WAIT_MAX`` cycles to writes on its bank is
       granted and the writes wait
     - ``operand``
   * - ``c_write_beats_read``
     - ``gzws_operand_checker``
     - a read below its wait bound loses its bank to a write in the same cycle
     - ``operand``
   * - ``c_alloc_on_take``
     - ``gzws_operand_checker``
     - a collector is allocated in the cycle in which dispatch takes it (DR19)
     - ``perf_issue_full``, ``operand``
   * - ``c_single_lane_subwarp``
     - ``gzws_operand_checker``
     - a sub-warp with exactly one valid lane is allocated
     - ``quarter_warps``, ``loop_divergent_exit``
   * - ``c_lsu_held_for_older``
     - ``gzws_dispatch_checker``
     - a complete LSU collector waits behind an older, incomplete LSU
       collector of the same warp (DR4)
     - ``store_load_conflict``
   * - ``c_credit_refused``
     - ``gzws_scheduler_checker``
     - an eligible warp is refused for lack of unit credits (DR1)
     - ``credit_exhaust``
   * - ``c_former_queue_full``
     - ``gzws_scheduler_checker``
     - the former queue holds ``FORMER_QUEUE_DEPTH`` instructions (DR1)
     - ``credit_exhaust``
   * - ``c_queue_charged_full``
     - ``gzws_top_queue_charge_checker``
     - the scheduler has charged every former-queue entry while the queue
       holds at least one instruction (DR26)
     - ``credit_exhaust``, ``sched_ctrl_full_queue``
   * - ``c_reserve_holds_other``
     - ``gzws_scheduler_checker``
     - a warp with enough credits is refused because its unit is reserved for
       another warp (DR18)
     - ``credit_exhaust``, ``perf_issue_full``
   * - ``c_reserve_served``
     - ``gzws_scheduler_checker``
     - the warp holding a reservation is picked (DR18)
     - ``credit_exhaust``, ``perf_issue_full``
   * - ``c_header_interleaved``
     - ``gzws_launch_checker``
     - a header of another workgroup is dropped while one is partly launched
       (DR16)
     - ``err_interleaved``, ``launch_interleave``
   * - ``c_header_waits_for_slots``
     - ``gzws_launch_checker``
     - the first header of a workgroup waits on the port for free slots (DR9)
     - ``launch_interleave``
   * - ``c_stack_full``
     - ``gzws_reconv_checker``
     - a stack holds ``STACK_DEPTH`` entries
     - ``nest_full_stack``, ``reconv``
   * - ``c_overflow_trap``
     - ``gzws_reconv_checker``
     - a stack-overflow trap is reported
     - ``nest_overflow``, ``csr_trap``
   * - ``c_uniform_taken``
     - ``gzws_reconv_checker``
     - a branch resolves with every active thread taken, so nothing is pushed
     - ``uniform_in_divergent``, ``reconv``
   * - ``c_pop_deferred``
     - ``gzws_reconv_checker``
     - the buffer head is at the top rpc while a branch of the warp is still
       pending, so the pop waits (DR3)
     - ``loop_divergent_exit``, ``reconv``
   * - ``c_barrier_wait_undrained``
     - ``gzws_reconv_checker``
     - a warp waits at a barrier before its own sub-warps have drained (DR5)
     - ``barrier_half_exited``
   * - ``c_barrier_counts_exited``
     - ``gzws_reconv_checker``
     - a barrier opens with at least one completed warp of the workgroup
       counted
     - ``barrier_half_exited``, ``reconv``
   * - ``c_done_after_exit_in_collectors``
     - ``gzws_top_checker``
     - a warp completes that still had sub-warps in collectors when it
       issued its EXIT
     - ``exit_in_flight``
   * - ``c_nodest_record_in_branch``
     - ``gzws_top_checker``
     - a destination-less ALU record arrives while branch records of the same
       warp are still owed (DR7)
     - ``nodest_before_branch``

The completed-warp count of ``c_barrier_counts_exited`` and the owed branch
records of ``c_nodest_record_in_branch`` are kept by the checkers themselves,
not read from the design.

Build and run
-------------

The testbench is built from the repository root:

.. code-block:: sh

   verilator --binary --timing --assert -Wall \
     -f rtl/gzws.f dv/checkers/*.sv dv/model/*.sv dv/tb/*.sv \
     --top-module tb_gzws_top -Mdir build/tb_r

and run from the repository root, because kernel and fixture paths are
relative to it (``+root=DIR`` changes that):

.. code-block:: sh

   build/tb_r/Vtb_gzws_top +test=kernel +kernel=dv/tests/cases/sm3_hash.s +seed=31
   build/tb_r/Vtb_gzws_top +test=err_no_entry +seed=1

A bound assertion that fails ends the run at once with a non-zero exit
status, because Verilator stops at the first assertion error. Neither the
test's last line nor the end-of-run figures are then printed. A run whose
events run out before the test ends prints
``FAIL: simulation stopped before the test ended`` and fails. For diagnosis
only, the plusarg ``+assert_off`` turns the bound assertions off so that the
model checks can run on. No listed test uses it.

The testbench takes every size, the variant and the wait limits from the
parameters of ``tb_gzws_top``, which are named as the parameter table of
:doc:`interface` names them, and passes them to ``gzws_top``. Their defaults
are build R's values, and build C is built by adding ``-GVARIANT=1
-GNUM_COLLECTORS=8 -GGROUP_SIZE=4`` to the command above
(``GZWS_PARAMS_c`` in ``rtl/gzws_params.mk``). The classes of the
testbench and of the model take the sizes and the variant as one ``config_t``
parameter, and ``gzws_ref_types`` derives from it every record whose widths
follow the sizes.

``tb_gzws_two_builds`` holds a build R and a build C instance of
``tb_gzws_top``, each with its own DUT, models and reference model, and runs
the test named by the plusargs on both at once. Each instance prefixes its log
lines with its hierarchical name (``tb_gzws_two_builds.build_r``, for example),
and the test passes
when both instances pass. ``make test`` builds it in ``build/sim/top-two`` and
runs ``basic`` (seed 1) and ``random_mixed`` (seed 23) on it, keyed
``basic-two`` and ``random_mixed-two``.

Parameter sweep
~~~~~~~~~~~~~~~

``make sweep`` builds the top-level testbench at the points of
``dv/tests/sweep.list`` and runs each point's tests on each variant named for
it. It is run outside CI. Each point is a build of its own
(``build/sim/top-VARIANT-sweep-NAME``), made by
``scripts/sim_build.sh`` with the point's sizes and variant given as
parameters of ``tb_gzws_top``. A run is keyed ``sweep/NAME-VARIANT/TEST``, and its log
and result are kept under ``build/test`` with that key. The builds of the
points selected are made first and their runs follow, ``SWEEP_JOBS`` at a time
(2 by default). The target ends with one line per point and variant (``pass``
or ``FAIL``, with the failing runs and their logs, and the issue rates of the
rate kernels), a total, and the build and run times, and it fails when any run
fails that ``dv/tests/known_failing.list`` does not name by its key.
``SWEEP_POINTS`` limits a run to the points named and ``SWEEP_TESTS`` to the
tests named (a kernel without ``kernel/``). A point whose selected tests are
all ``lint`` is not built, and a build whose sizes and compiled sources have
not changed is kept.

The points together reach both ends of every range on both variants, in the
points ``min`` and ``max``, and the corner shapes below. ROWS is
``WARP_WIDTH`` / ``NUM_LANES``.

.. csv-table::
   :header-rows: 1

   Point, Variants, Warps, Width, Lanes, ROWS, Banks, Collectors, Registers, Stack, Group, Shape
   ``min``, "R, C", 4, 32, 8, 4, 2, 2, 16, 8, 1, every size at the bottom of its range
   ``max``, "R, C", 32, 128, 32, 4, 8, 8, 128, 32, 32, "every size at the top of its range, the largest practical build"
   ``one_row``, "R, C", 8, 32, 32, 1, 4, 4, 32, 16, 8, "one row per warp (DR11), one fetch group"
   ``sixteen_rows``, "R, C", 16, 128, 8, 16, 8, 2, 64, 16, 4, sixteen rows (DR2) on two collectors
   ``odd_sizes``, C, 12, 64, 16, 4, 4, 3, 64, 16, 5, "warp and collector counts that are not powers of two, and a last fetch group of two"
   ``two_banks``, "R, C", 16, 64, 16, 4, 2, 8, 128, 32, 2, "two banks with eight collectors, where the issue rate is reported (DR14)"
   ``eight_rows``, C, 8, 64, 8, 8, 8, 4, 16, 8, 1, "16 registers over eight banks, two words per bank, warp and row"
   ``wide_lanes``, "R, C", 4, 64, 32, 2, 2, 6, 128, 32, 4, 32 lanes with two rows
   ``eight_warps``, "R, C", 8, 64, 16, 4, 4, 4, 64, 16, 2, "the fewest warps, banks and collectors at which the issue-rate target is stated"

Every point runs ``lint`` (Verilator -Wall with the waivers of
``rtl/gzws_lint.vlt``, and slang, with the point's parameters, as ``make lint``
does for the shipped builds), the testbench's built-in tests (``basic``,
``branchy`` on seed 7, the seven ``err_*`` tests with ``err_interleaved`` on
seed 3, and ``csr_basic``, ``csr_counters`` and ``csr_trap``), the corner
cases ``nest_full``, ``stack_overflow`` and ``barrier_exited``, the kernel
``random_sixteen`` (seed 23), and ``reset_alone``, ``reset_first_cycle`` and
``reset_traffic`` (seed 5). The built-in tests take their warp count, width
and stack depth from the build. The points with 64 or more registers and warps
of 64 or more threads also run ``loop_divergent_exit`` (seed 11) and
``if_else`` (seed 7), and those of them with eight or more warps
``random_mixed`` (seed 23), because these kernels name ``r60`` to ``r63``,
launch 64-thread warps, and ``random_mixed`` puts its eight launches in one
workgroup. ``two_banks`` and ``eight_warps`` also run the rate set,
``perf_issue_full`` (seed 28), ``perf_issue_row`` (seed 29) and
``perf_collect_latency`` (seed 33), and ``eight_warps`` runs
``perf_issue_scattered`` (seed 32) as well. The target prints their issue
rates. The specification's issue-rate and collect-latency targets apply at
``eight_warps`` only, the one point with eight or more warps, four banks and
four collectors that has the 64 registers these kernels name (``one_row`` has
32). At ``two_banks`` a two-source stream needs three accesses on two
single-port banks, which bounds its rate at 0.67 (0.8 for
``perf_collect_latency``, in which half of the instructions write), so the
kernels' 0.9 check is a known failure there.
``sm3_hash`` is not run in the sweep, because its fixtures hold 128 messages
(two warps only at ``WARP_WIDTH`` = 64), it names ``r0`` to ``r49``, and one
run takes about nine minutes of processor time.

The table gives one run of ``make sweep`` with ``SWEEP_JOBS=3`` on commit
b56add8, in which every point and variant was built and every test run. It
took 26 min 38 s of wall time and 56 min of processor time, and ended with 16
of 16 builds passing, 359 runs passed, none failed and 6 known failures.
The issue rates are those of ``perf_issue_full``, ``perf_issue_row``,
``perf_collect_latency`` and, at ``eight_warps``, ``perf_issue_scattered``, in
that order.

.. csv-table:: Sweep results (passed, failed and known failing runs)
   :header-rows: 1

   Point, Variant, Passed, Failed, Known failing, Tests other than lint, Issue rates, Measured by, RTL
   ``min``, R, 20, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``min``, C, 20, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``max``, R, 23, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``max``, C, 23, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``one_row``, R, 20, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``one_row``, C, 20, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``sixteen_rows``, R, 23, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``sixteen_rows``, C, 23, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``odd_sizes``, C, 23, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``two_banks``, R, 23, 0, 3, "all run", "0.656, 0.629, 0.764", ``make sweep``, b56add8
   ``two_banks``, C, 23, 0, 3, "all run", "0.656, 0.629, 0.764", ``make sweep``, b56add8
   ``eight_rows``, C, 20, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``wide_lanes``, R, 22, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``wide_lanes``, C, 22, 0, 0, "all run", "no rate kernel", ``make sweep``, b56add8
   ``eight_warps``, R, 27, 0, 0, "all run", "0.998, 0.948, 0.998, 0.997", ``make sweep``, b56add8
   ``eight_warps``, C, 27, 0, 0, "all run", "0.998, 0.948, 0.998, 0.915", ``make sweep``, b56add8

At ``two_banks`` every run outside the rate set passed on both variants, and
the three rate kernels are known failures with the same figures on both. They
miss the kernels' issue-rate check of 0.9, as the bank count requires.
``perf_issue_row`` also misses its 99th-percentile check of 6 with 9, and
``perf_collect_latency``, with writing records in 40 % of the cycles, misses
its median check of 2 with 4 (99th percentile 6). ``perf_issue_full`` gives a
median of 5 and a 99th percentile of 6, at its check. The specification sets
none of these limits at two banks.

The rate kernels launch as many warps as the build holds, up to 16, so at
``eight_warps`` they run on 8 warps, 4 banks and 4 collectors, the smallest
configuration at which the specification states the issue-rate and
collect-latency targets. Every run met 0.9, and ``perf_collect_latency``, with
writing records taken in 52 % of the cycles, met the collect-latency target
(median 2, 99th percentile 6) with 1 and 4 on both variants. The table below
gives the runs of ``make sweep`` at the seeds of ``dv/tests/sweep.list``, and
the lowest and highest issue rate of each kernel on seeds 32 to 41, run on the
point's binaries with
``scripts/run_test.sh KEY kernel/KERNEL build/sim/top-VARIANT-sweep-eight_warps SEED``.
The collect-latency median and 99th percentile were the same on every seed of
a kernel and variant. Full and one-row masks give the same figures on both
variants. This is expected, because the point gives both variants the same
collectors and fetch groups, and with these masks every lane of a sub-warp
carries the same row in either packing, so its reads and writes meet the same
banks. The median of 3 cycles of the scattered masks on variant C is
measured at full writeback load, and the specification's median of 2 applies
at half load.

.. csv-table:: Rate kernels at ``eight_warps`` (RTL of commit 9f71b7f)
   :header-rows: 1

   Kernel, Variant, Seed, Issue rate, Collect-latency median, 99th percentile, Issue rate on seeds 32 to 41
   ``perf_issue_full``, R, 28, 0.9980, 2, 4, 0.9968 to 0.9980
   ``perf_issue_row``, R, 29, 0.9475, 2, 5, 0.9422 to 0.9547
   ``perf_issue_scattered``, R, 32, 0.9967, 1, 3, 0.9961 to 0.9967
   ``perf_collect_latency``, R, 33, 0.9977, 1, 4, 0.9973 to 0.9982
   ``perf_issue_full``, C, 28, 0.9980, 2, 4, 0.9968 to 0.9980
   ``perf_issue_row``, C, 29, 0.9475, 2, 5, 0.9422 to 0.9547
   ``perf_issue_scattered``, C, 32, 0.9153, 3, 5, 0.9056 to 0.9211
   ``perf_collect_latency``, C, 33, 0.9977, 1, 4, 0.9973 to 0.9982

Fetch-group sizes 1, 2, 4 and 16 on build C are run separately by
``make perf-groups``, which runs ``perf_issue_full``, ``perf_issue_row``,
``perf_issue_scattered`` and ``perf_group_move`` at each size on seed 28. A
run that misses a target fails the target unless
``dv/tests/known_failing.list`` names its key (``KERNEL-c-gSIZE``).

Issue-rate seed sets
~~~~~~~~~~~~~~~~~~~~

The specification's issue-rate target must hold on every seed, so
``make perf-seeds`` runs ``perf_seeds_full``, ``perf_seeds_row`` and
``perf_seeds_scattered`` on seeds 32 to 41 on build R, build C and build
``c4`` (build C with four collectors, the count at which the issue-rate
target is stated).
Each run fails when its issue rate is below 0.9, its collect-latency median is
above 2 or its 99th percentile is above 6. The streams run at full writeback
load, so the median check is stricter here than the specification's latency
target, which is stated at half load and is measured by
``perf_collect_latency``. The target ends with one line per stream and build
giving the lowest, median and highest issue rate (to four places), collect
median and 99th percentile over the ten seeds, and it fails when a run fails
that ``dv/tests/known_failing.list`` does not name. Runs that are not list
entries are keyed ``KERNEL-SEED`` on build R and ``KERNEL-SEED-BUILD`` on the
others, as entries of the lists would be. ``PERF_KERNELS``, ``PERF_BUILDS`` and
``PERF_SEEDS`` select a part of the sets. The figures are given in the README.

Seed 32 of each stream on each of the three builds is also an entry of
``dv/tests/kernels.list``, so ``make test`` runs nine of the 90 runs and
builds ``c4``. The complete sets are run outside CI because of their cost.
With ``make -j2 perf-seeds`` the 90 runs took 3665 s and 4844 s of processor
time (RTL of commit e7a3923), and the ``c4`` build 5.8 minutes of processor
time.

The collect-latency median at full writeback load stays above 2 on the
one-row and scattered runs. A shorter read wait bound lowers it at a cost in
issue rate, because urgent reads then hold back the launch writes and the
writes whose retirement returns credits. On build C with scattered masks at
seed 32 (RTL of commit 0f82261, each bound on a copy of the tree), the figures
were these.

.. list-table::
   :header-rows: 1

   * - ``READ_WAIT_MAX``
     - Collect median
     - Issue rate
   * - 3 (shipped)
     - 4
     - 0.951
   * - 2
     - 3
     - 0.938
   * - 1
     - 2
     - 0.917

CI
--

``.ci/run`` runs ``make lint``, ``make elab`` and ``make formal`` beside
``make test``, then ``make coverage`` and ``make mutants`` in that order, and
prints the wall and processor time of each stage. The time of the test stage is
set by how the testbenches are compiled.

A run of the top-level testbench spends nearly all of its time in the
combinational evaluation of the design, in procedural loops that Verilator
keeps as loops (``--unroll-count 1``) and in the helper functions of the
Verilator runtime, which gcc inlines only when it optimizes. So
``scripts/sim_build.sh`` compiles the generated C++ of every testbench at -O1,
with the constructor files at -O0. The one exception is the initial block of
``tb_gzws_top``. Verilator inlines every task it calls, so it becomes one
coroutine of about 55,000 lines, on which gcc at -O1 takes minutes and more
than 2 GB. It runs once per test, so the file that holds it is compiled at -O0.
The unit testbenches drive their traffic from their initial blocks and are
optimized throughout.

Every generated C++ file starts by including one header, which pulls in the
Verilator runtime headers and the header of every generated class. The
makefile that Verilator writes precompiles it twice, at -O1 for the optimized
files and at -O0 for the constructor files, and ``scripts/sim_build.sh`` has
every file read its precompiled copy. The file that holds the test sequence
is compiled at -O0 and reads the -O0 copy, because gcc rejects a precompiled
header made at another optimization level. Because every file includes every
class header, a mutant whose fault changes a generated header recompiles every
file with or without the precompiled header. ccache runs in depend mode
(``CCACHE_DEPEND``), in which it takes the include files of a compile from
the compiler's dependency output and never runs the preprocessor.

Every build log (``build/sim/*/build.log``) ends with the processor time of
the build, Verilator and compiler included, as ``times`` prints it, and every
test log ends with Verilator's ``cpu`` line for the run.

The processor time of a stage, of a formal file and of a mutant is read from
the children's line of the shell's ``times`` by one function of
``scripts/run_results.sh``, in whole seconds. A line that it cannot read fails
the formal file, leaves the mutant's row out of ``build/mutants/seconds.tsv``
and shows the stage's processor time as unknown, so it is never taken as zero.

The figures below are of one clean ``.ci/run`` on 8 cores (commit 37f61a0).
The whole run took 1229 s of wall time and 7,560 s of processor time, against
the aim of half an hour and the target of 6,000 s. A second clean run, on
commit 4d69b88 and on a machine shared with a sweep and a synthesis, took
1442 s and 7,750 s (lint 21 s, elab 447 s, formal 1083 s, test 3652 s,
coverage 7 s and mutants 2540 s of processor time).

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall time
     - Processor time
   * - ``make lint``
     - 79 s
     - 23 s
   * - ``make elab`` (builds R, C and the two-instance netlist)
     - 569 s
     - 420 s
   * - ``make formal``
     - 1021 s
     - 1025 s
   * - ``make test`` (144 runs)
     - 672 s
     - 3373 s
   * - ``make coverage``
     - 7 s
     - 6 s
   * - ``make mutants`` (43 rows run)
     - 550 s
     - 2713 s

In the test stage the nine builds took 2,300 s of processor time and the 144
runs 996 s. The top-level builds took 350 s (build R), 368 s (build C), 259 s
and 279 s (test builds ``c4`` and ``g1``) and 515 s (the two-build
testbench), and the unit testbenches 89 s to 149 s each. The longest runs
were ``sm3_hash-c`` (112 s), ``sm3_hash`` (60 s), ``credit_exhaust-c`` (26 s)
and ``perf_issue_full-c`` (24 s), against 795 s, 309 s, 141 s and 150 s with
the top-level testbench at -O0. In the mutants stage the builds took 2,147 s
and the test runs 231 s. A fault in a module with several instances, or in a
part of the design that every generated file includes, is compiled afresh in
full (371 s for M007 in ``gzws_fifo`` and for M028 in the scheduler), and a
fault elsewhere takes most objects from the compiler cache (12 s to 64 s).

A clean ``.ci/run`` of commit 5e082ce, which reads the precompiled headers,
runs ccache in depend mode and runs the scheduler covers with ``boolector``,
was made in a fresh clone with an empty ``HOME`` and with ``CI_JOBS=1`` and
``FORMAL_JOBS=1``, so that at most four processes of it ran at once, on the
8-core machine while other jobs ran on it. Every stage passed. The run took
3177 s of wall time and 4,145 s of processor time.

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall time
     - Processor time
   * - ``make lint``
     - 23 s
     - 15 s
   * - ``make elab``
     - 353 s
     - 236 s
   * - ``make formal``
     - 743 s
     - 633 s
   * - ``make test`` (144 runs)
     - 1787 s
     - 1647 s
   * - ``make coverage``
     - 7 s
     - 5 s
   * - ``make mutants`` (43 rows run)
     - 1383 s
     - 1606 s

In the test stage the nine builds took 1,105 s and the 144 runs 498 s. In the
mutants stage the builds took 1,222 s and the test runs 126 s, and M007 and
M028, which compile the top-level testbench afresh, took 176 s and 165 s to
build. The test runs took half of the 996 s of the 8-job run above, although
the precompiled headers leave the code that they execute as it was. Fewer
processes sharing the cores account for much of that drop, with the changes
of the RTL and testbench between the two commits, which were not measured
apart. This run therefore shows the processor time at one job per stage, and
`Build and proof time`_ gives the saving of each change.

A clean ``.ci/run`` of commit b56add8 on 8 jobs, in a fresh clone with an
empty ``HOME``, on the same machine while a synthesis and a sweep ran beside
it at low priority, passed every stage in 1828 s of wall time and 5,320 s of
processor time.

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall time
     - Processor time
   * - ``make lint``
     - 180 s
     - 20 s
   * - ``make elab``
     - 861 s
     - 282 s
   * - ``make formal``
     - 1770 s
     - 837 s
   * - ``make test`` (144 runs, 4 known failures)
     - 910 s
     - 1933 s
   * - ``make coverage``
     - 9 s
     - 5 s
   * - ``make mutants`` (43 rows run)
     - 909 s
     - 2243 s

The mutants stage ended with 40 rows killed, 2 proved equivalent, 1 waived,
none surviving and 6 gone. The lint stage starts together with the
builds of the elab, formal and test stages, which lengthens its wall time.

A kernel's ``.max_cycles`` sets the testbench's cycle watchdog, which ends a
run that hangs, as a mutant can make it. ``perf_issue_full`` (and
``perf_seeds_full``, which includes it) sets it to 65,000 cycles. The stream
ends at cycle 32,727 on build C (``make build/test/perf_issue_full-c.result``),
and at the issue rate of the ``two_banks`` sweep point, the lowest that any
target measures, it ends at cycle 49,783 (``make sweep``, ``two_banks``).

Build and proof time
~~~~~~~~~~~~~~~~~~~~

The figures of this section were measured on the RTL of commit b21c14f, on
an 8-core machine that other jobs loaded about three times over, with
``/usr/bin/time`` (user and system time of the command and its children).
Load raises processor time, so the figures are higher than on a quiet
machine, where build R took 282 s before the change. Before and after runs
were made side by side, so they share the load.

The table gives the processor time of each build of the test stage, made by
``make build/sim/DIR/built SIM_JOBS=2`` with the compiler cache off
(``CCACHE_DISABLE=1``). Before is ``scripts/sim_build.sh`` of commit b21c14f,
which built both precompiled headers but had no file read them, and after is
the script with the precompiled headers read.

.. csv-table::
   :header-rows: 1

   Build (``build/sim/DIR``), Before, After
   ``top-r``, 294 s, 171 s
   ``top-c``, 323 s, 199 s
   ``top-c-c4``, 245 s, 157 s
   ``top-c-g1``, 249 s, 162 s
   ``top-two``, 420 s, 336 s
   ``unit-scoreboard``, 72 s, 54 s
   ``unit-reconv``, 114 s, 98 s
   ``unit-operand``, 108 s, 83 s
   ``unit-operand_c``, 129 s, 85 s
   all nine, "1,954 s", "1,345 s"

In build R the 46 constructor files went from 134 s to 44 s and the 18 class
files from 48 s to 23 s, while the design's evaluation files, the initial
block at -O0 (31 s) and the Verilator runtime (19 s) changed little. The unit
testbenches have fewer small files, so they gain less. With an empty compiler
cache, as in CI, build R took 349 s before, 205 s with the precompiled headers
and 183 s with ccache in depend mode as well.

After such a build had filled the cache, ``scripts/mutants_run.sh M007 M008
M013 M034`` with ``MUTANT_JOBS=1`` built the four mutants in the times below
(the build column of ``build/mutants/seconds.tsv``). All four were killed in
each run. Depend mode served the same 227 of 385 compiles from the cache as
the default mode.

.. csv-table::
   :header-rows: 1

   Row, Fault in, Before, Precompiled headers, And depend mode
   M007, ``gzws_fifo``, 325 s, 182 s, 165 s
   M008, ``gzws_former``, 28 s, 21 s, 22 s
   M013, ``gzws_launch``, 35 s, 27 s, 30 s
   M034, ``gzws_writeback``, 49 s, 41 s, 43 s

``make test`` on the nine binaries built with the precompiled headers ended
with 144 passed, 0 failed and the 4 known failures.

Each task below was run alone with ``sby -f FILE.sby TASK`` and the engine
shown. Every cover run that passed reached each cover at the same step as
the engine in use. ``btor btormc`` reports no cover by name or step, so it
cannot show the steps that `Formal proofs`_ lists.

.. csv-table:: Processor time of cover and proof tasks
   :header-rows: 1

   File and task, Engine now, Other engines
   ``gzws_scheduler`` ``cover``, "``smtbmc boolector``, 94 s and 89 s", "``smtbmc yices`` (before), 100 s and 107 s; ``smtbmc bitwuzla``, 129 s; ``btor btormc``, 99 s"
   ``gzws_scheduler_wait`` ``cover_g1``, "``smtbmc boolector``, 108 s and 135 s", "``smtbmc yices`` (before), 140 s and 154 s"
   ``gzws_scheduler_wait`` ``cover_g4``, "``smtbmc boolector``, 78 s and 67 s", "``smtbmc yices`` (before), 85 s and 74 s"
   ``gzws_reconv`` ``cover``, "``smtbmc yices``, 92 s", "``btor btormc``, 74 s; ``smtbmc boolector``, 236 s; ``smtbmc bitwuzla`` reached the last cover after 8.5 minutes of wall time and was stopped at 15 minutes while writing its trace"
   ``gzws_hazard`` ``r_cover``, "``smtbmc bitwuzla``, 67 s", "``smtbmc yices``, 162 s; ``smtbmc boolector``, 162 s; ``btor btormc``, 138 s"
   ``gzws_hazard`` ``r_prove``, "``smtbmc bitwuzla``, 54 s", "``abc pdr`` was stopped undecided after 210 s of wall time, against 56 s for ``smtbmc bitwuzla``"

Where a task has two figures, the second pair of runs was made side by side.
The three scheduler cover tasks therefore use ``boolector``, and the other
tasks keep their engines.

The elab stage took 84 s (``make elab-r``), 63 s (``make elab-c``) and
143 s (``make elab-two``). Yosys gives 67 % to 77 % of each run to ``check``,
which runs on the design as ``read_slang`` flattens it and finds loops that
cross module ports only there, so the passes were left as they are.

The Verilator runtime files are compiled by the same command in every build
with coverage and in every build without, so the compiler cache can serve one
compile of each variant to every other build, as it did to the mutants above.
A runtime library would need the same two variants, so it was not tried. The
test builds ``c4`` and ``g1`` differ from build C in one size each, but every
generated file includes the header of every class, so no object of one can be
taken for another, and this was not tried either. Verilator itself takes
about 6 s of a top-level build, so its thread settings were not measured.
``--nounroll`` for the ``yices`` tasks was tried before and did not lower the
processor time of the formal stage.

Formal proofs
-------------

``make formal`` runs every ``.sby`` file in ``dv/formal`` with SymbiYosys, one
file after another in name order (also under ``make -j``), and passes ``-j 2``
to SymbiYosys (``FORMAL_JOBS``), so at most two solver processes run at once.
It fails on any task that does not pass, an undecided or timed-out one
included. The harnesses are built at the reduced size of
``dv/formal/sizes.f``, which gives them to every harness as parameters: 4
warps of 8 threads on 4 lanes, 2 banks, 2 collectors, 16 registers and a
stack depth of 8. Each property is asserted
twice on the same condition signals of ``gzws_top_formal_checker``: as an
immediate assertion in the harness for the proof, and as concurrent SVA in the
checker, which is bound into ``gzws_top`` in every top-level test.

Every property is proved unbounded. A ``prove`` task is a k-induction with
the ``smtbmc`` engine or a property-directed reachability run (``abc pdr``),
and each ``cover`` task must reach every cover statement of its harness, so
that the cases the proof is about are shown to occur. The one lemma checked by
``abc bmc3``, the scheduler's pick round, is checked from every state that
meets the proved invariants, which makes it unbounded too (below). The hazard
tasks use the ``bitwuzla`` solver, because ``yices`` does not decide their
induction step within five minutes. The cover tasks of the two scheduler
files, apart from ``cover_free``, use ``boolector``, which reaches the same
covers at the same steps in less processor time than ``yices``
(`Build and proof time`_).

.. list-table::
   :header-rows: 1
   :widths: 34 20 20 26

   * - Property
     - Harness and task
     - Mode and depth
     - Covers reached (cover task, step)
   * - every active thread is emitted exactly once, in exactly *k* sub-warps,
       *k* being the number of non-empty rows (variant R)
     - ``gzws_former``, ``r_prove``
     - unbounded, induction depth 10
     - ``c_subwarps`` for *k* = 1 (4) and *k* = 2 (5), ``c_single_thread``
       (4), ``c_full_warp`` (5), ``c_behind_full_queue`` (11), in ``r_cover``
   * - column packing: every active thread exactly once, in exactly as many
       sub-warps as the fullest column has threads (variant C)
     - ``gzws_former``, ``c_prove``
     - unbounded, induction depth 10
     - ``c_subwarps`` for *k* = 1 (4) and *k* = 2 (5), ``c_single_thread``
       (4), ``c_rows_packed`` (4), ``c_full_warp`` (5),
       ``c_behind_full_queue`` (11), in ``c_cover``
   * - RAW and WAW at the pick and at issue: no source or destination of the
       instruction has a pending write (variants R and C)
     - ``gzws_hazard``, ``r_prove``, ``c_prove``
     - unbounded, induction depth 2
     - ``c_raw_pick`` (7), ``c_waw_pick`` (7), in ``r_cover`` and ``c_cover``
   * - RAW at a collector: no source of an allocated sub-warp is owed a write
       by an earlier instruction (variants R and C)
     - ``gzws_hazard``, ``r_prove``, ``c_prove``
     - unbounded, induction depth 2
     - ``c_raw_collect`` (11)
   * - WAR at the pick: the destination is not a source that an older
       instruction of the warp has yet to read (variants R and C)
     - ``gzws_hazard``, ``r_prove``, ``c_prove``
     - unbounded, induction depth 2
     - ``c_war_pick`` (10)
   * - WAR at a collector: when the first sub-warp of an instruction is
       allocated, no collector still has its destination unread (variants R
       and C)
     - ``gzws_hazard``, ``r_prove``, ``c_prove``
     - unbounded, induction depth 2
     - ``c_war_collect`` (14)
   * - every valid lane of every source of a sub-warp is read exactly once,
       from bank (register + warp + row) mod ``NUM_BANKS`` of its own row at
       address {warp, row, register / ``NUM_BANKS``}, with no write on that bank
       in the same cycle, and a complete collector holds the words those reads
       returned (variants R and C)
     - ``gzws_operand_formal``
     - unbounded on both variants, the reads by ``abc pdr`` (``place_r``,
       ``place_c``) and the words held by k-induction of depth 3
       (``data_r``, ``data_c``)
     - three sources, a shared source, refill on take, rows differing by lane
       (C), all by step 10
   * - a collector is complete within ``READ_WAIT_MAX`` + ``NUM_COLLECTORS`` x
       ``NUM_SOURCES`` - 1 cycles of its allocation (8 at the proof size), and
       is never reallocated while it holds a sub-warp (variants R and C)
     - ``gzws_operand_formal``
     - unbounded (``abc pdr``)
     - a completion one cycle short of the bound
   * - the mask of a stack level when the warp returns to it equals the mask
       at the divergence that made it a reconvergence entry, less the threads
       that exited in between, and the active mask never holds an exited thread
     - ``gzws_reconv``, ``prove``
     - unbounded, induction depth 3
     - ``c_returned`` (15), ``c_returned_after_exit`` (16),
       ``c_returned_nested`` (21), in ``cover``
   * - a ready warp is picked within the wait bound of :doc:`interface`
       (section Performance), 140 cycles at the proof size with *B* = *Q* = 2,
       at fetch groups of 2, 1 and 4 warps
     - ``gzws_scheduler_wait``, ``bound``, ``bound_g1``, ``bound_g4``
     - unbounded, induction depth 3, with the round lemma assumed
     - ``c_overdue_picked`` (6), ``c_full_while_overdue`` (6),
       ``c_reserve_served`` (25), ``c_every_phase`` (26), in
       ``cover`` of ``gzws_scheduler``; all four in ``cover_g1`` and the last
       two in ``cover_g4``; ``c_two_reservations`` (1) in ``cover_free``
   * - round lemma: a warp requesting in the priority set is picked within a
       round, (``NUM_WARPS`` + 1)(*Q* + 1) cycles
     - ``gzws_scheduler_wait``, ``round``, ``round_g1``, ``round_g4``
     - unbounded, ``abc bmc3`` to depth 26 from every state that meets the
       scheduler invariants
     - (the covers above)
   * - the scheduler invariants: counter ranges, the reservation against the
       starving warps, the unit masks and the age order, both round-robin
       masks, the held winner, the active group, and the harness's held heads
       against the wait counters
     - ``gzws_scheduler``, ``invariants``, and ``gzws_scheduler_wait``,
       ``invariants_g1``, ``invariants_g4``
     - unbounded, induction depth 4
     - (the covers above)

The hazard harness runs on both variants. The scheduler and scoreboard do not
depend on the variant, and the harness takes *k* from the variant's packing, so
the variant C tasks check the same hazard logic behind column-packed
sub-warps. Both variants reach every hazard cover at the same step.

The covers of the former follow one watched instruction, chosen freely at
issue. ``c_subwarps`` is reached when its last sub-warp is allocated after
exactly *k* sub-warps, for every *k* from 1 to ``ROWS``.
``c_single_thread`` is an instruction with one active thread (in variant C the
corner case of a sub-warp with a single lane), and ``c_rows_packed`` a variant C
sub-warp whose lanes carry different rows. ``c_behind_full_queue`` is an
instruction of two sub-warps issued behind three queued instructions, a busy
working register and a stalled output, which is the longest wait in the former.
The hazard covers each follow one instruction that was held at the buffer head
by the hazard named and is then picked (``c_raw_pick``, ``c_waw_pick``,
``c_war_pick``), or whose sub-warp reaches a collector after it was held
(``c_raw_collect``, ``c_war_collect``), so each proof is shown to cover a
dependent pair.

Both harnesses watch one instruction at a time, chosen by a free input at
issue, and identify its sub-warps by counting the sub-warps still owed by the
instructions ahead of it. The invariants that make the properties inductive are
stated in ``dv/formal/gzws_former_lemmas.svh`` and in the hazard harness, and
are proved together with the properties:

* the former queue holds a contiguous run of entries, and the scheduler's count
  of them is exact,
* the sub-warps owed equal the sum of *k* over the output register, the working
  register and the queue,
* the watched instruction sits in its queue slot, the working register or the
  output register, with its remaining threads, its remaining count, its sources
  and the number of sub-warps ahead of it,
* the checker's pending count of the observed register equals the scoreboard's
  and is at most ``ROWS``,
* the checker's unread count of the observed register equals the reads still
  owed by the former,
* the scheduler's record of the last pick matches the instruction in S1.

Two deliberate test bugs, each applied to a copy of the RTL outside the tree,
show that the proofs are not vacuous. Dropping one thread from the former's
remaining mask fails ``a_owed_total`` at step 4 of the variant R proof, and
removing the WAR term from the scoreboard's hazard check fails
``a_hazard_war_pick`` at step 6 of a bounded run of the hazard harness.

The hazard properties are kept per register in the checker. The hazard harness
checks them for one warp and register chosen freely in the first cycle and held,
which stands for every warp and register because no check of one register
depends on another. The harness assumes that a buffer head is held until it is
popped or flushed, that masks are never empty and *k* is the variant's
sub-warp count of the mask, that releases come only for issued and unreleased
writes, at most one per register per cycle, and that credits return only while
charged.
The collectors are modelled in the harness: each reports its unread sources
until a free input reads them, and frees itself only once all are read. Launch
and records without a write are tied off, and so is the count of records taken
by writeback, which feeds only the idle-record error. The checker in simulation
takes the unread sources of the collectors from ``gzws_operand`` as they are
reported to the scoreboard, and counts the reads of sub-warps not yet in a
collector itself.

The second-release properties are computed by their own bound checkers
(``gzws_operand_rows_checker``, ``gzws_reconv_mask_checker`` and
``gzws_scheduler_bound_checker``), which are bound into their units in every
top-level test. The harnesses assert the same condition signals immediately.
Unbounded results come from ``abc pdr`` or from k-induction with
``smtbmc``, and bounded ones from ``abc bmc3``.
The operand and reconvergence harnesses have cover statements, run as
``cover`` tasks of their ``.sby`` files, that show their cases reached.

The operand harness drives the ports of ``gzws_operand``. Sub-warps have at
least one valid lane, and in variant R all lanes carry one row. Dispatch takes
only complete collectors, and writes keep off banks that an urgent read holds,
which are the contracts of dispatch and writeback that
``gzws_operand_checker`` asserts. The register banks are replaced by
``dv/formal/gzws_ram_1rw_free.sv``, which stores nothing and returns a free
bit in bit 0 of every read, so the proof checks which bank and address each
word comes from rather than what the banks hold. Every bit of a word takes the
same path. Writes may come in any cycle to any lane, bank and address. The
completion bound follows from the urgent reads. Two cycles after an
allocation, every read of an older collector that is still pending has waited
``READ_WAIT_MAX`` cycles, and a cycle later so have those of the new
sub-warp. An urgent read wins over writes, so from then on each cycle grants
one read on the bank, the oldest first, until the last read of the collector
is granted. At most ``NUM_COLLECTORS`` x ``NUM_SOURCES`` reads are granted in
that time, and the collector is complete in the cycle its last word returns.
The covers reach a collector still incomplete one cycle before the bound,
three distinct sources, a shared source, a refill in the cycle of a take and,
in variant C, lanes of one sub-warp in different rows.

The words held are proved by k-induction with invariants asserted in the
harness for every busy collector: its fields and source leaders equal the
checker's record of the sub-warp, each needed read of a leading source is
exactly one of pending, returning or arrived, a shared source arrives with its
leader, a collector has no read pending or returning for a source, lane or
slice it does not need, the bank of every needed read is that of its own
row, and an arrived word equals the word the checker sampled. An idle
collector has nothing pending or returning.

Three deliberate test bugs, each applied to a copy of the RTL, show that these
proofs are not vacuous. With ``~bank_q`` in place of ``bank_q`` in the
collector's forwarded word, so that the word comes from the other bank of the
lane, ``data_c`` fails the induction step on ``l_words`` and a bounded run of
the copy fails ``a_read_data`` at step 3. With a popped entry keeping its
exited threads, the reconvergence ``prove`` task fails the induction step on
``a_mask_exited`` and a bounded run at depth 22 fails it at step 16. With the
reconvergence entry written with the not-taken threads only
(``top_q[w].active & ~taken_active`` in place of ``top_q[w].active`` in the
stack write word), the induction step fails on ``l_tracked_write``, and so
does a bounded run at step 10.

The reconvergence harness checks one stack level, chosen freely as a warp and
a depth in the first cycle, so every level is covered. The stack RAM is
replaced by ``dv/formal/gzws_ram_1rw_tracked.sv``, which keeps only the word at
that level's address and returns free data for every other address, so the
other levels of the stack may hold anything. The scheduler is modeled: a warp
is issued only if it was ready in the previous cycle and not issued then, with
its current sub-warp count. Branch records arrive only for a warp with a branch
pending and records owed, with any lanes and taken bits. Launches go to idle
slots with a non-empty mask, and only the watched slot and the one after it
are launched. Buffer heads carry any PC. The covers reach a return to the
watched level with a non-empty mask (15 cycles), one with threads exited in
between (16 cycles), and a return to level 2 inside an outer divergence (21
cycles).

The reconvergence proof is a k-induction of depth 3. Its invariants are
asserted in the harness (labels ``l_*``) and proved with the properties:

* every warp is in a defined state, a live warp's depth is 1 to
  ``STACK_DEPTH``, and a warp that pops is at depth 2 or more,
* the overflow flag of a pending branch matches the warp's depth, and a warp
  writing the stack has room for every entry it writes,
* the checker's exited mask of a live warp equals the unit's own,
* a warp has at most one stack read in flight, only while it waits for it,
  and the read is of the level below its top,
* every stack RAM access stays inside the region of the warp that made it,
* once the divergence of the watched level is recorded, the warp stays deeper
  than that level, apart from the two write states of that divergence, and the
  branch did not replace its top,
* the write of the reconvergence entry carries the recorded mask, the RAM keeps
  it once written, no write reaches the watched word while the level is armed,
  and a read of that word on its way back for a pop to the level carries the
  recorded mask.

The scheduler harness (``gzws_scheduler_formal``) drives the ports of
``gzws_scheduler`` at the proof size with fetch groups of 2 warps, and the
tasks whose names end in ``_g1`` and ``_g4`` repeat it with groups of 1 warp
and of all 4 warps. ``GROUP_WAIT_LIMIT`` and ``CREDIT_WAIT_LIMIT`` are set to
4 and 2 as parameters of the harness, and the environment bounds *B* and *Q*
of the wait bound to 2 and 2 by the defines ``GZWS_RETURN_BOUND`` and
``GZWS_POP_BOUND``, all in the ``read_slang`` lines of the ``.sby`` files. The
bounds stay defines because the checker that uses them is bound into every
``gzws_scheduler``, and a bind cannot take a parameter of the harness. The shipped
builds use limits of 64 and 16. The counters are sized from the same
parameters and compared with them, so the proof checks the same logic with
shorter counts. At these sizes a pick round *P* is 15 cycles, a reservation
*T* 19 and the wait bound 140 cycles.

The harness assumes that a ready warp stays ready with the same head and
sub-warp count until it is picked and is then neither waiting on a
long-latency result, at a barrier nor stopped, that credits come back only
while charged and the queue pops only while it holds entries, that a unit
with charged credits returns one in every *B* cycles and a full queue pops in
every *Q* cycles (the gap counters of ``gzws_scheduler_bound_checker``), and
that no warp is launched. One watched warp is chosen freely in the first
cycle.

The bound is proved by phases, as derived in :doc:`design` (section
Scheduler, Wait bound), in three steps with no circular assumption:

#. The ``invariants`` tasks prove by k-induction that every reachable state
   meets the scheduler invariants (labels ``l_*``): counters in range, a warp
   starving exactly when its refused count is at ``CREDIT_WAIT_LIMIT``, a
   starving warp eligible and held, both round-robin masks all ones above one
   position, the active members those of the active group, a held winner
   eligible with a unit head, a reservation held by a starving warp with a
   head for that unit or by the warp picked in the previous cycle, the unit
   masks following the reservations, and the age order of the starving warps
   a strict total order.
#. The ``round`` tasks prove the pick-round lemma (``s_round``): every run of
   cycles in which a warp requests in the priority set without a pick is
   shorter than a round. They start without a reset from any state that meets
   the invariants, which are assumed in every cycle, with every run count at
   zero, and check to depth 26, past the step at which a run one cycle longer
   than the lemma allows would show. A run starts in a reachable state, so
   this covers every run.
#. The ``bound`` tasks assume the lemma and prove by k-induction, from reset,
   the wait bound together with the invariants of the phase counts (labels
   ``m_*``): the wait equals the sum of the phase counts, at most 2 cycles
   before eligibility, the cycles outside the set at most the group wait
   count, the cycles in the set at most one round per refused cycle plus the
   current run, each holder's short cycles bounded by its credit returns and
   then a run, and the starving cycles at most *T* + 3 for every older
   starving warp of the unit already served plus the cycles of the current
   reservation, with the served and the still older warps together fewer
   than ``NUM_WARPS``.

A run of the ``round`` task on a copy of the harness with the round one
cycle shorter shows that the lemma is tight at the proof size. It fails at
step 14: warp 0 requests from step 0 and is picked after warps 2, 1, 2 and 3,
with the full queue turning back every winner for two cycles first. Warp 2 is
held from before the run, and each later pick is the one the pointer makes
towards warp 0. In a copy in which overdue warps are left out of the
priority set, the ``bound`` task fails its induction step on the count of
cycles outside the set.

The ``cover`` task of ``gzws_scheduler.sby`` runs from reset and reaches an
overdue warp picked in place outside the active group and a full former queue
while a warp is overdue (step 6), a reservation holder picked (step 25)
and a pick of the watched warp after a wait that passed through the set, the
starving phase and the reservation (step 26). ``cover_g1`` and
``cover_g4`` reach the same cases at groups of 1 and 4 warps, the overdue
cases only where there is more than one group. Two reservations at once need
two units nearly out of credits and were not reached from reset within 27
steps, so ``cover_free`` reaches them from a state that meets the invariants,
with both made during the trace (step 1).

The bound checker asserts the same bound in every top-level test of both
builds. The units and the former of the testbench meet no fixed *B* or *Q*, so
the checker takes for each wait the widest credit-return gap of the warp's
own unit and the widest full-queue gap seen during that wait, and checks the
wait against the formula with those values. At the end of each test it
prints ``FIGURE sched_wait=W bound=X`` for the longest wait, with ``MET`` or
``MISSED``, the warp and clock of its pick, and the wait that came closest to
its own bound. A wait past its bound fails ``a_wait_bound`` and the test,
which stops before the figure is printed. In a copy of the checker with the
bound cut to 20 cycles, ``credit_exhaust`` on build R failed on
``a_wait_bound`` at clock 1975.

The run times below come from runs of each task alone with
``sby -f FILE.sby TASK``, and of the two scheduler files as a whole with
``sby -f -j 2``, as ``make formal`` runs them, on an 8-core machine shared
with other runs. The wall time is the elapsed time and the process time is
the processor time that SymbiYosys reports, Yosys front end included. The
last column gives the commit whose RTL was proved. The RTL files and harnesses
of the former and operand tasks have not changed since. Every file passed
again in the formal stage of the last ``.ci/run`` on the current RTL, whose
result is given in the README.

.. csv-table::
   :header-rows: 1

   File and task, Result, Wall time, Process time, RTL
   ``gzws_former`` ``r_prove``, "pass, unbounded", 30 s, 16 s, commit 350adc6
   ``gzws_former`` ``c_prove``, "pass, unbounded", 30 s, 16 s, commit 350adc6
   ``gzws_former`` ``r_cover``, "pass, every cover reached by step 11", 14 s, 7 s, commit 350adc6
   ``gzws_former`` ``c_cover``, "pass, every cover reached by step 11", 16 s, 9 s, commit 350adc6
   ``gzws_hazard`` ``r_prove``, "pass, unbounded", 58 s, 51 s, commit 62d3bec
   ``gzws_hazard`` ``c_prove``, "pass, unbounded", 51 s, 49 s, commit 62d3bec
   ``gzws_hazard`` ``r_cover``, "pass, every cover reached by step 14", 117 s, 88 s, commit 62d3bec
   ``gzws_hazard`` ``c_cover``, "pass, every cover reached by step 14", 142 s, 100 s, commit 62d3bec
   ``gzws_operand`` ``place_r``, "pass, unbounded", 5 s, 4 s, commit 350adc6
   ``gzws_operand`` ``data_r``, "pass, unbounded", 10 s, 8 s, commit 350adc6
   ``gzws_operand`` ``progress_r``, "pass, unbounded", 6 s, 5 s, commit 350adc6
   ``gzws_operand`` ``place_c``, "pass, unbounded", 22 s, 18 s, commit 350adc6
   ``gzws_operand`` ``data_c``, "pass, unbounded", 15 s, 13 s, commit 350adc6
   ``gzws_operand`` ``progress_c``, "pass, unbounded", 52 s, 45 s, commit 350adc6
   ``gzws_operand`` ``cover_r``, "pass, every cover reached by step 10", 7 s, 6 s, commit 350adc6
   ``gzws_operand`` ``cover_c``, "pass, every cover reached by step 10", 14 s, 10 s, commit 350adc6
   ``gzws_reconv`` ``prove``, "pass, unbounded", 11 s, 9 s, commit 62d3bec
   ``gzws_reconv`` ``cover``, "pass, covers reached at steps 15, 16 and 21", 95 s, 85 s, commit 62d3bec
   ``gzws_scheduler`` ``invariants`` and ``cover`` in one run with ``-j 2``, "pass: the invariants unbounded, covers reached at steps 6, 6, 25 and 26", 77 s, 77 s, commit dbbfb3c
   "``gzws_scheduler_wait``, all 11 tasks in one run with ``-j 2``", "pass: the round lemma and the bound unbounded at groups of 2, 1 and 4 warps, ``cover_g1`` reaching steps 6, 6, 25 and 26, ``cover_g4`` 25 and 26, and ``cover_free`` step 1", 105 s, 170 s, commit dbbfb3c


``make formal`` prints the wall and processor time of each file, SymbiYosys,
Yosys and the solvers included, and their sum. The process time that
SymbiYosys prints for a task also counts the tasks of its file that finished
before it, so only the figure of the last task of a file stands for the whole
file, and the summary leaves these figures out. In the formal stage of a
clean ``.ci/run`` (commit 37f61a0), beside the test stage, the files took 52 s
(``gzws_former``), 279 s (``gzws_hazard``), 121 s (``gzws_operand``), 110 s
(``gzws_reconv``), 140 s (``gzws_scheduler``) and 323 s
(``gzws_scheduler_wait``) of processor time, 1025 s in all. The cover tasks
take most of it. These figures were taken before the scheduler cover tasks
moved to ``boolector``. On commit 61d5d80, which has them, ``make formal``
passed every file in 671 s of processor time: 35 s (``gzws_former``), 199 s
(``gzws_hazard``), 72 s (``gzws_operand``), 67 s (``gzws_reconv``), 101 s
(``gzws_scheduler``) and 197 s (``gzws_scheduler_wait``). It ran alone on a
loaded machine and not beside the test stage, so it is not a measure of the
engine change.

Mutants
-------

The mutants in ``dv/mutants/mutants.tsv`` are deliberate test bugs: one-line
faults, each applied to a copy of the tree and run against the test named in
its row by ``make mutants``. ``dv/mutants/README.md`` describes the draw, the
run and the outcomes. The first 30 rows were drawn across the units, half of
them in control logic. Later draws added rows M031 to M037 on the write slots
and on the lines of the writeback unit and the collector that changed with the
forwarded operand path (``scripts/mutants_draw.sh --since ca5346e`` with the
table sizes 33, 35 and 37 and one file each). The outcome counts of the last
run are given in the README.

``make mutants`` makes each mutant's binary and runs its test as two timed
steps, and reports the processor time of both for every row
(``build/mutants/seconds.tsv``). M031 hangs ``perf_issue_full-c`` and is
killed by the kernel's cycle watchdog, so its cost follows the ``.max_cycles``
of that kernel (56 s of run time at 65,000 cycles). The 21 rows that name a
top-level test each pay a top-level build. Their units sit in no unit
testbench, apart from the merge stage of M038, whose fault the reconvergence
testbench runs to its cycle limit. A one-line fault in the scoreboard, built
with ``scripts/sim_build.sh unit scoreboard r`` in a copy of the tree after
``make build/test/scoreboard.result``, recompiled 2 of the 19 files of the
testbench and took 11 s of processor time, so the compiler cache serves the
unchanged parts of a unit testbench.

.. list-table:: Later rows and the check that catches each
   :header-rows: 1

   * - Row
     - Fault
     - Test
     - Caught by
   * - M031
     - the slot push of slice 0 never cleared, so it sticks once set
     - ``perf_issue_full-c``
     - the cycle watchdog at cycle 200007, with no warp done
   * - M032
     - a slot queue filled by every record that needs it, taken or not
     - ``perf_issue_full-c``
     - the writeback checker, a bank write matching no taken record
   * - M033
     - the launch write wait never cleared, so every launch write is overdue
     - ``perf_issue_scattered``
     - gone, its text left the file with the lane-by-lane launch writes
   * - M034
     - every written record needs every bank of its slices
     - ``random_mixed``
     - the writeback checker, a bank write matching no taken record
   * - M035
     - a port's retirement tail moved by the next port's acceptance
     - ``perf_issue_scattered``
     - ``a_credit_return_charged``
   * - M036
     - forwarded read data given to the next source
     - ``operand``
     - the operand compare against the model
   * - M037
     - operands zeroed on the valid lanes instead of the invalid ones
     - ``operand``
     - the operand compare against the model

Rows whose text has left its file are marked gone and are not run: M012 and
M033, and M022 to M025, whose lines moved into ``gzws_rr_pick``,
``gzws_reconv_report``, ``gzws_reconv_merge`` and a changed
``gzws_reconv_stack`` when the reconvergence unit was split. The text of M021
stands at two lines of ``gzws_reconv.sv``, and the row was moved by hand to the
one in the warp state machine, where it was drawn.

Rows M038 to M049 come from the draw
``scripts/mutants_draw.sh --since 7293bd0 49`` over the lines of every unit
added or changed since the draw of M031 to M037. Each next line is taken from
the file with the fewest rows, so the twelve rows fall on the four files split
out of the reconvergence unit and on its stack, and none on the scheduler, the
instruction buffer or the write slots, which already held three or four rows
each. Six of the twelve are control logic, and the table holds 25 control rows
of 49. The test column was chosen from the coverage data of the runs present at
the draw (the reconvergence testbench, ``random_mixed`` and
``sched_ctrl_full_queue``).

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
     - Caught by
   * - M038
     - taken bits set for every thread outside the record
     - ``random_mixed``
     - the dispatch compare against the model, a sub-warp that matches no
       expected sub-warp
   * - M039
     - the branch record stage set valid by reset
     - ``reconv``
     - ``merge_stage_pending``
   * - M040
     - the warp of each trap record given to the next warp's record
     - ``reconv``
     - the trap compare against the model
   * - M041
     - the workgroup of a started warp stored for the next warp
     - ``reconv``
     - the completion compare against the model
   * - M042
     - a warp's trap recorded from the next warp's trap
     - ``reconv``
     - the trap compare against the model
   * - M043
     - the warp of each stack access given to the next warp's access
     - ``reconv``
     - the testbench's hang check, a warp still busy at the cycle limit
   * - M044
     - the stack read stage set valid by reset
     - ``reconv``
     - ``stack_read_return``
   * - M045
     - the output of every round-robin pick set valid by reset
     - ``reconv``
     - ``done_once``
   * - M046
     - the payload register of every round-robin pick set to ones at reset
     - ``reconv``
     - survives, waived
   * - M047
     - the payload of the next requester registered for the granted one
     - ``reconv``
     - ``a_pick_payload``
   * - M048
     - the sub-warp count of variant C used in variant R
     - ``reconv``
     - the sub-warp count compare against the model
   * - M049
     - a row counted when it is not full instead of when it is not empty
     - ``reconv``
     - the sub-warp count compare against the model

M038 names ``random_mixed`` rather than the reconvergence testbench, which
runs each of its programs to its cycle limit and with this fault takes longer
than the wall-clock limit. M044 is caught by ``stack_read_return`` of the
reconvergence checker, which asserts that a stack read returns to its warp
exactly three cycles after its grant, as :doc:`design` states.

The rows below are resolved without a killing test.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Resolution
   * - M026
     - ``>`` made ``>=`` in the elaboration-time search for the largest unit
       credit limit
     - proved equivalent by eqy on build R
   * - M028
     - the fetch-group logic elaborated on build R, which has one group
     - proved equivalent by eqy on build R; build C has four groups and
       elaborates the same logic either way
   * - M023
     - the completion arbiter of the reconvergence unit stops rotating
     - waived while its line existed, because the interface gives no order
       between the completions of different warps; now gone
   * - M046
     - the payload register of ``gzws_rr_pick`` set to ones at reset
     - waived, because the payload is read only with its valid, which stays
       low from reset to the first grant, so the reset value is never seen

The proof of M028 first runs ``opt -full`` and ``opt_dff -sat`` on both
designs. In the mutant the active-group register is reset to every warp and
never loaded, because with one group the next group always equals the current
one, so ``opt_dff`` replaces it by that constant, which is the tie-off of the
original. Without these passes eqy finds no match for the register and fails.

One further deliberate test bug is run by hand, outside ``make mutants``, to
show that ``sfu_starvation`` catches a warp starved of unit credits. In a copy
of the tree outside the repository, the line
``reserve_valid_d[unit] = 1'b1;`` of ``rtl/gzws_scheduler.sv`` is changed to
``reserve_valid_d[unit] = 1'b0;``, so no unit is ever reserved for a waiting
warp. Build R of the copy is built with ``make build/sim/top-r/built`` and the
kernel is run with
``scripts/run_test.sh sfu_starvation kernel/sfu_starvation build/sim/top-r 19``
(what ``make build/test/sfu_starvation.result`` runs). On the RTL of commit
28ce1f0 the test failed on the testbench's wait bound at cycle 1694 with
"launch 7 (warp 7) has waited 1001 cycles for a dispatch at pc 4", the full
warp at its first SFU instruction, and the longest wait of the run reached
2376 cycles. Unchanged, the kernel passed with a longest wait of 117 cycles on
build R and 118 on build C.

Equivalence with the release RTL
--------------------------------

``make equiv`` proves with eqy that the whole ``gzws_top`` of the current RTL
is equivalent to the ``gzws_top`` of a reference commit. The reference is
``EQUIV_REF``, by default commit 2b476a3, the RTL of release 1.0, in which the
sizes and the variant are set by defines. ``BUILD`` (``r`` or ``c``) selects
the build and ``EQUIV_SIZE`` the sizes: ``layout`` for the reduced sizes of
the layout flow and ``full`` for the shipped ones. The target runs
outside CI and keeps its files in ``build/equiv/BUILD-SIZE``.

The ``rtl`` and ``syn`` folders of the reference are exported there with
``git archive``. The reference is read with the defines of its own
``syn/gzws_layout.f`` (at the layout sizes) and of its build's file list
(``rtl/gzws_r.f`` or ``rtl/gzws_c.f``), so it must be a commit whose sizes are
still set by these defines, such as 2b476a3 or d43344b. The current RTL is
read with its file list less any ``+define+`` line, and every size, the
variant and the wait limits are given as parameters of ``gzws_top``, the
``VERILOG_TOP_PARAMS`` that ``syn/config.mk`` passes to the layout flow
(``GZWS_PARAMS_layout`` of ``rtl/gzws_params.mk`` at the layout sizes). On the
commits that still had size defines (b21c14f and d43344b in the table below),
the package defaults were then those of the full size, so a unit whose logic
still took a size from ``gzws_pkg`` would have failed the check at the layout
sizes. A package size that only set the width of a wire whose extra bits
nothing drives or reads was not caught, as the length of the operand read list
in the top was not before commit d1d7b5b.

slang keeps the first definition of a macro, so the layout sizes of the
reference are placed ahead of its build's own defines. Note that the layout
flow of the reference commit passed them in the other order, so a layout of
build C at that commit would have been elaborated with 8 collectors, not the 2
of ``syn/gzws_layout.f``. The current flow takes the collector count from the
top parameter, which is 2. Variant C was not laid out at the reference commit.

Both sides are read by ``read_slang`` with the hierarchy kept, as the layout
flow reads them, and are then flattened. The RAM model ``gzws_ram_1rw`` is a
black box on both sides. Every instance (the register banks and the stack RAM)
is emptied and removed by ``expose -evert``, which turns its inputs (clock,
enable, write, address and write data) into outputs of the top that are
compared, and its read data into an input that both sides share. Arrays that
``read_slang`` infers as memories are mapped to flops. eqy matches nets by name
and proves one partition per net, with the matched nets that feed a partition
equal on both sides. A partition is first given to the SAT solver of Yosys (temporal
induction of at most 5 steps, 20 s), and one not proved in that time to
``abc pdr``.

The target fails when eqy does not end with PASS, when any partition is not
proved (failed, undecided or ended by an error), when a port of one top is
missing from the other, and when a named net of either design has no net of
the same name in the other. It prints the wall and processor time of the run
and the result.

.. list-table:: Runs of ``make equiv``
   :header-rows: 1

   * - Build
     - Sizes
     - RTL and reference
     - Result
     - Partitions
     - Jobs
     - Wall time
     - Processor time
     - Peak memory
   * - R
     - layout
     - b21c14f against 2b476a3
     - equivalent
     - 1294
     - 4
     - 256 s
     - 383 s
     - 1.4 GB
   * - C
     - layout
     - b21c14f against 2b476a3
     - equivalent
     - 1329
     - 2
     - 264 s
     - 353 s
     - 1.5 GB
   * - R
     - layout
     - d43344b against 2b476a3
     - equivalent
     - 1294
     - 2
     - 190 s
     - 352 s
     - 1.3 GB
   * - C
     - layout
     - d43344b against 2b476a3
     - equivalent
     - 1329
     - 2
     - 193 s
     - 359 s
     - 1.4 GB
   * - R
     - layout
     - 07b1be6 against 2b476a3
     - equivalent
     - 1294
     - 2
     - 201 s
     - 332 s
     - 1.4 GB
   * - C
     - layout
     - 07b1be6 against 2b476a3
     - equivalent
     - 1329
     - 2
     - 205 s
     - 343 s
     - 1.5 GB
   * - R
     - full
     - d43344b against 2b476a3
     - not done, stopped at 4.3 GB with 1932 partitions proved and none
       failed
     - 2246
     - 2
     -
     -
     - 4.3 GB
   * - C
     - full
     - d43344b against 2b476a3
     - not run
     -
     -
     -
     -
     -
   * - R
     - layout
     - 4794175 against d43344b
     - equivalent
     - 1294
     - 2
     - 300 s
     - 352 s
     - 1.6 GB
   * - C
     - layout
     - 4794175 against d43344b
     - equivalent
     - 1329
     - 2
     - 276 s
     - 361 s
     - 1.5 GB
   * - C
     - layout
     - b56add8 against b21c14f
     - equivalent
     - 1329
     - 2
     - 255 s
     - 338 s
     -
   * - C
     - layout
     - b56add8 against b21c14f as its layout flow read it
     - equivalent
     -
     - 2
     - about 5 min
     -
     -

The runs were made on an 8-core machine shared with other runs. The two runs
on commit d43344b ran at the same time, and so did the two on commit 07b1be6.
The peak memory is the largest sum of the resident memory of all processes of
a run, sampled every 2 s outside the target. At the layout sizes every partition was
proved by the SAT step. Commit 4794175 takes every size from parameters and
has no size defines left in the package, so its run was made in a copy of
that tree with this target added.

Commit b21c14f is the RTL of the build C layout. The second run against it
was made by hand, outside the target, with the same eqy file: the reference
was read as the layout flow of that commit read it, with build C's own
defines ahead of the layout sizes and with the flow's parameters of
``gzws_top``. slang then gives the reference's package 8 collectors, so its
top holds an operand read list of 24 entries where the units drive and read 6,
and the run shows that the current top is equivalent to that laid-out top. No
net of either side was left unmatched.

The full-size check of build R has not been completed. Each design holds
about 259,000 cells after the arrays are mapped to flops, and reading,
combining and partitioning them takes about 5 minutes. A first run (RTL of
commit b21c14f, 4 jobs) was stopped by hand after 700 s with 191 partitions
proved, because it would have taken more than an hour beside a layout run on
the same machine. Two later runs on commit d43344b, with 3 and then 2 jobs,
were stopped when the memory of the run passed 4 GB, after 1934 and 1932
partitions had been proved and none had failed. Both were stopped about 20 s
after the SAT step had started on the pending-write counts of the scoreboard
(``u_scoreboard.count_d`` and ``u_scoreboard.count_q``). The partition of
``u_scoreboard.count_q`` alone, run by hand with ``abc pdr`` as the strategy
runs it, passed in 678 s with 0.6 GB. In the last run 20 partitions had run the
SAT step to its 20 s limit and were still waiting for ``abc pdr``, among them
the entries and write data of the dispatch queues, the instruction buffer
heads and the forwarded words of two collectors. Build C at full size was not
run.

Two faults, each applied to a copy of the tree, make the check fail on build
R at the layout sizes. Row M030 of the mutant table (the scoreboard count
written for the next warp) fails the partition of
``u_scoreboard.count_d``. The lowest bit of the bank address inverted at the
RAM port (``.address (address ^ 1)`` in ``gzws_regfile``) fails the address
partitions of all four banks, the outputs that ``expose -evert`` made of the
black-box inputs included.

The check does not cover:

* the RAM model itself and the synthesis RAM wrapper ``syn/gzws_ram_1rw.sv``,
* the elaboration checks of the current ``gzws_top``, which make no logic, and
  its range warning, which ``read_slang`` leaves out because it defines
  ``SYNTHESIS``,
* bits that the reference leaves undefined, which the eqy miter does not
  compare,
* configurations other than those in the table, and the synthesized or laid
  out netlists.

Limits
------

* CTRL instructions are not seen at the ports. Their effect is checked through
  the sub-warps that follow, the REDIRECT and STOP commands and ``done``.
* A REDIRECT is accepted when its PC is the next matching entry of the model's
  list of control-flow targets, so an extra redirect to a correct PC is not
  flagged.
* A row index not below ``ROWS`` can be encoded only where ``ROWS`` is 1, so the
  builds with four rows do not exercise that case of ``LAUNCH_BEAT_ORDER``.
* The collect-latency figure is internal. It is measured by the operand-path
  testbench and, at the top level, by the bound probe
  ``gzws_collector_latency_checker``.
* Whether a lane write was held in its write slot, whether two records of one
  port completed in one cycle, and when a launch register write reached its
  bank are not seen at the ports. ``same_cycle_writes``, ``raw_held_lane``,
  ``duplicate_last_record`` and ``relaunch_traffic`` build the traffic in which
  these happen and check the results, and the bound checkers see the events
  themselves.
* A sub-warp dispatched after its warp's STOP shows that the warp exited with
  work inside the block, not that this work sat in a collector rather than in
  the former or a dispatch register.
