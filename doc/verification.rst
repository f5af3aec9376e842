Verification
============

The block is verified at its ports by a SystemVerilog testbench that runs
test kernels against a transaction-level reference model. The model and the
testbench are written from the interface specification (``doc/interface.rst``)
alone. Every expected value comes from the model, from the testbench's own
unit models, or from an independent implementation such as OpenSSL, and never
from the design. Internal invariants are checked by concurrent assertions in
bound checker modules (``dv/checkers``), which run in every test.

The load-store unit and the cluster of the issue stage with that unit have a
chapter of their own (``doc/verification_lsu.rst``).

Reference model
---------------

The model (``dv/model/gzws_ref_model.sv``, package ``gzws_ref_model``) is a
behavioral interpreter of the decoded instruction format, the opcode tables and
the reconvergence-stack rules of the interface specification. It runs every
launch of a kernel before the simulation starts. Warps run in launch order,
each up to a barrier or its end, and a barrier opens when its arrived and
completed warps make up the workgroup. Memory is shared by all warps, so a
kernel must not let warps communicate through memory except across a barrier.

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

.. csv-table::
   :header-rows: 1

   Component, Behavior
   kernel loader, "reads the kernel format below and fills the model's program, launches and memory"
   fetch model, "one stream per warp, driven by START, REDIRECT and STOP, one instruction per credit with random latency, at most one instruction per cycle. Past the end of the program it presents an illegal CTRL opcode. With ``fetch_same_cycle`` a credit can also be spent in the cycle in which the block returns it."
   launch driver, header then register beats (one per register and row) with valid held until ready and random gaps. The first header of a workgroup index waits until the previous use of that index has completed.
   unit models, "ALU, MUL, SFU and LSU with random latency, random ``dispatch_ready`` and random withholding of ready records. The LSU model has its own memory and performs each access when it takes the sub-warp. With ``duplicate_last_record`` a unit presents a copy of a warp's last record in the cycle after the block takes the original, the launch driver presents no new header until the copy is taken, and a START for the copy's warp before then fails the test."
   APB driver, "setup and access phases, waits for ``apb_pready``"
   watchdog, fails the test when the launches have not all completed within ``max_cycles``
   wait bounds, "with ``warp_wait_limit`` set, fails the test when a started warp that still owes sub-warps goes that many cycles without a dispatch, and with ``launch_beat_wait_limit`` set, when a register beat waits that many cycles for ``launch_ready``"
   bound probes, "``gzws_collector_latency_checker`` measures every sub-warp from its allocation to the first cycle it is complete and prints the median, the 99th percentile and the longest. ``gzws_top_load_checker`` counts the cycles that take a writing record. ``gzws_scheduler_group_checker`` counts group moves, picks of overdue warps and cycles without a pick while a warp had credits and queue space, and prints ``FIGURE group_wait=W limit=64``. ``gzws_scheduler_bound_checker`` fails the test when a ready warp waits past the scheduler's wait bound and prints ``FIGURE sched_wait=W bound=X`` (`Scheduler wait bound`_)."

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

The testbench judges records only as the interface specification states them
at the ports, and makes no assumption about when the block takes a record or
writes its lanes. A record is outstanding from dispatch until the block takes
it. A sub-warp dispatched after its warp's STOP was inside the block when the
warp's last EXIT issued, which is how the testbench shows at the ports that a
warp exited with sub-warps still in flight. Slots are assigned by the block,
and the testbench maps a slot to a launch at START, in launch order.

End of a run
~~~~~~~~~~~~

After the testbench has printed ``PASS`` or ``FAIL:``, the probes print their
figures and make the checks that the kernel asks for in their final blocks,
whatever failed first. A failed check prints an ``ERROR`` line, also when the
run has already printed the 20 error lines that the log allows, and a failed
run ends with ``%Fatal: ... test NAME seed N failed`` and a non-zero exit
status. Every testbench and probe with a final block registers in
``gzws_run_end_pkg`` and closes there at the end of its final block, and only
the last to close calls ``$fatal``, because ``$fatal`` exits at once and would
keep later final blocks from printing. A probe added with a final block must
take part as well.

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
relative to ``dv/tests/cases``, and must be the only thing on its line. The
included instructions take the next PCs, and their labels and directives
belong to the kernel. Includes nest up to eight files deep. A label may be
defined only once in a kernel and the files it includes. Errors give the file
and line in which they occur. The files that kernels share are kept in
``dv/tests/cases/common`` and are not kernels themselves.

.. csv-table:: Instruction forms (*d* destination, *a*, *b*, *c* sources 0 to 2)
   :header-rows: 1

   Form, Mnemonics
   "``op d, a, b``", "``add sub and or xor shl shr sra rotl rotr seq sne slt sltu andn``, ``mullo mulhu mulhs``"
   "``op d, a``", ``not mov clz popc brev bswap``
   "``op d, a, imm``", ``addi subi andi ori xori shli shri srai rotli rotri seqi snei slti sltui``
   "``op d, a, b, c``", ``sel add3 xor3 maj choose mad``
   "``movi d, imm`` and ``tid d``", immediate and thread index
   "``op a, b, target, rpc``", ``beq bne blt bge bltu bgeu``
   "``op a, imm, target, rpc``", ``beqi bnei blti bgei bltui bgeui``
   "``lw d, a, imm`` and ``sw b, a, imm``", "load from and store to byte address *a* + *imm* (for ``sw``, source 0 is *a* and source 1 is *b*)"
   "``nop``, ``jmp target``, ``exit``, ``bar``", CTRL
   ``raw unit=U op=OP [d=N] [a=N] [b=N] [c=N] [imm=V] [branch=1] [target=L] [rpc=L]``, "any encoding, for illegal units and opcodes"

A destination written as ``-`` clears ``dst_valid``. An rpc may be ``none``
(the all-ones PC). Fields that a form does not name are zero, and ``src_valid``
has a bit set only for each source the form names.

.. csv-table:: Directives
   :header-rows: 1

   Directive, Meaning
   ``.warps N``, "launches (default 1), launch *i* being the *i*-th header presented"
   ``.resident_warps N``, "N launches, or ``NUM_WARPS`` where the build holds fewer warps. Where a kernel gives this and ``.warps``, the later line sets the count."
   ``.threads N``, threads per launch (default ``WARP_WIDTH``)
   ``.threads_list N0 N1 ...``, threads of each launch in turn
   ``.wgsize N``, "warps per workgroup (default all launches). The workgroup index is the launch index divided by N, modulo ``NUM_WARPS``."
   ``.entry label``, start PC (default 0)
   ``.init rN KIND``, "initial value of rN in every thread, with KIND ``tid``, ``gtid`` (launch index x ``WARP_WIDTH`` + tid), ``warp`` (launch index), ``lane``, ``row``, a constant or ``rand`` (per thread, from the seed)"
   ``.mem ADDR V0 V1 ...``, initial memory words from byte address ADDR
   ``.include PATH``, "the lines of the file PATH, relative to ``dv/tests/cases``"
   ``.memfile PATH ADDR``, "initial memory from a file of hexadecimal words, one per line, PATH relative to the repository root"
   ``.check_mem ADDR COUNT``, names a region that is compared and logged separately (every word the model holds is compared in any case)
   ``.expect_digest PATH ADDR``, "compares memory from ADDR with the hexadecimal words in PATH, which come from an independent implementation"
   ``.max_cycles N``, watchdog limit
   ``.knob NAME VALUE``, "sets a testbench knob, which a plusarg ``+NAME=VALUE`` overrides"

.. csv-table:: Knobs
   :header-rows: 1

   Knob, Default, Meaning
   "``fetch_latency_min``, ``fetch_latency_max``", "1, 4", "cycles from a credit, START or REDIRECT to the instruction"
   ``fetch_same_cycle``, 0, "1 lets the fetch model present a warp's next instruction in the cycle in which ``fetch_credit_valid`` returns a credit of that warp, when no other instruction is presented in that cycle. The credit is read one time unit after the other inputs change. The credit must still be on the port at the falling edge, and a kernel run fails when no credit was spent in this way."
   "``alu_latency_min``, ``alu_latency_max`` (also ``mul_``, ``sfu_``, ``lsu_``)", "1, 6", cycles from taking a sub-warp to presenting its record
   ``dispatch_stall``, 20, percent of cycles in which each unit holds ``dispatch_ready`` low
   ``writeback_stall``, 20, percent of cycles in which a unit withholds a ready record
   ``sfu_interval``, 1, the SFU takes at most one sub-warp every N cycles
   ``launch_order``, ``sequential``, "``interleave`` puts the first header of the next workgroup (with its register beats) inside a partly launched workgroup. The block must drop it and set ``LAUNCH_INTERLEAVED``, and the header is presented again in turn."
   ``reset_at``, none, "asserts ``rst_n`` for three cycles this many cycles after the first launch, resets every model and runs the kernel again from the start, with the first launch header and an APB read of ``ID`` presented in the first cycle after the reset. The header must be held for that cycle and taken in the next."
   "``target_issue_rate``, ``target_slot_use``", none, "prints the measured figure against the target and fails the test when the figure is below it (``check_issue_rate`` is another name for ``target_issue_rate``, which takes precedence)"
   ``max_cycles``, 200000, watchdog limit
   ``warp_wait_limit``, none, cycles a started warp that owes sub-warps may go without a dispatch
   ``launch_beat_wait_limit``, none, cycles a register beat may wait for ``launch_ready``
   ``duplicate_last_record``, 0, "1 repeats the last record of every warp once, and ``RECORD_IDLE_WARP`` is then expected"
   ``min_dispatch_after_stop``, 0, sub-warps that must be dispatched after their warp's STOP
   "``check_collect_median``, ``check_collect_p99``", none, "the collect-latency probe prints ``FIGURE collect_median=X target=N`` (likewise ``collect_p99``) with ``MET`` or ``MISSED``, and fails the test when a checked figure is above the value"
   ``check_group_wait``, none, "the fetch-group probe prints ``FIGURE group_wait_check=W target=N`` with ``MET`` or ``MISSED``, W being the longest wait of a warp from ready outside the active group to its pick, and fails the test when W is above N or no such wait occurred"
   ``min_stopped_group_moves``, none, fails the test when the active group moved fewer times than this off a group with a stopped or trapped member that was still draining (``FIGURE stopped_group_moves``)
   ``max_busy_group_moves``, none, "fails the test when the active group moved more times than this while a live member was neither waiting on a long-latency result, at a barrier nor stopped (``FIGURE busy_group_moves``)"

The issue rate is the ``SUBWARPS`` register, read over APB at the end, divided
by the cycles from the first to the last dispatch. Every kernel run prints it
to four places in a line ``N sub-warps in M cycles from the first dispatch to
the last, R a cycle``. A kernel with a target also prints ``FIGURE
issue_rate=X target=Y MET`` (or ``MISSED``, likewise ``slot_use``) to three
places and fails when the figure is below the target, so a figure of 0.8996 is
printed as 0.900 and ``MISSED``. The collect-latency and fetch-group probes
read their knobs from the kernel and from the files it includes, as the
kernel loader does.

Issue-loss probe
~~~~~~~~~~~~~~~~

``gzws_top_issue_loss_checker`` is bound into ``gzws_top`` and, in a kernel
that sets ``target_issue_rate``, charges every cycle without a sub-warp
written into a collector to exactly one cause, over the window from the first
to the last such write. A cycle in which the former offers nothing is charged
to the scheduler four cycles earlier, to the first that applies of a control
instruction picked, the former queue full, and the state of the warp nearest
to a pick (unit credits, another warp's reservation, the two-cycle rule, the
scoreboard, an empty instruction buffer, and a pending branch, pop, redirect
or barrier, in that order). A cycle in which no collector takes the offered
sub-warp is charged to a complete collector waiting for its dispatch queue, or
else to the oldest collector, by the cause that refused its read in the cycle
before (a write, an urgent read or an older read). The causes are printed as
``FIGURE issue_loss_CAUSE=N`` and sum to the lost cycles. The probe also
prints the rate over the cycles with at least eight live warps and the
fetch-port count (presented, taken and flushed).

Tests
-----

A test is selected by ``+test=NAME`` and seeded by ``+seed=N``, which feeds
every random choice in the testbench. Every test ends with the line ``PASS``,
or with ``FAIL:`` and the first error, and the run then ends as described in
`End of a run`_.

.. csv-table::
   :header-rows: 1

   Test, What it does
   ``kernel``, runs ``+kernel=dv/tests/cases/NAME.s`` against the model
   "``basic``, ``branchy``", "small built-in kernels (partial warps, a divergent loop, a barrier with a store read by another warp after it)"
   ``err_dead_warp``, an instruction for a warp never started is dropped and sets ``FETCH_DEAD_WARP``
   ``err_no_entry``, "with the LSU stalled and both buffer entries full, an instruction without a credit is dropped and sets ``FETCH_NO_ENTRY``, and the kernel then completes"
   ``err_held_credit``, "an instruction for a warp whose credit is held behind a branch, with one buffer entry free, is dropped and sets ``FETCH_NO_ENTRY``, and the kernel then completes"
   ``err_pop_credit``, "with both buffer entries full, an instruction presented one to six cycles before the credit of an issue is dropped and sets ``FETCH_NO_ENTRY``, in one run from reset for each cycle, and the kernel then completes"
   ``err_no_entry_held``, "with the ALU stalled, a uniform branch stays unresolved after its issue and the fetch credits popped around it are held, so the buffer has a free entry but fetch has no credit. An instruction sent anyway is dropped and sets ``FETCH_NO_ENTRY``, and the kernel then completes."
   ``fetch_credit_same_cycle``, "with ``fetch_same_cycle`` set, the credit of an issue with both buffer entries full, and the two credits held behind a never-taken branch once it resolves, are each spent in the cycle in which they are presented. The instructions must be taken with no error bit set and the kernel must complete. ``branchy`` then runs with the same knob."
   ``fetch_before_command``, "a first run finds the cycles of a warp's START and of the REDIRECT of its jump, and each later run from reset presents an instruction without a credit two cycles, one cycle or no cycle before one of them. Two cycles before, it is dropped and sets ``FETCH_DEAD_WARP`` (START) or ``FETCH_NO_ENTRY`` (REDIRECT). Otherwise it is dropped with no error bit. The kernel then completes in every run."
   ``err_idle_record``, "a record for an idle warp is taken, dropped and sets ``RECORD_IDLE_WARP``"
   ``err_bad_header``, "size 0, size above ``NUM_WARPS``, thread count 0, thread count above ``WARP_WIDTH`` and a size differing from the workgroup in use"
   ``err_group_full``, a header for a workgroup whose warps are all running
   ``err_beat_order``, "a register beat with no launch open, and a header in place of a register beat"
   ``err_interleaved``, the ``interleave`` launch order
   ``csr_basic``, "``ID``, reset values, ``pslverr`` on an unmapped address, ``IRQ_ENABLE``"
   ``csr_counters``, "``SUBWARPS`` against the model and its clear on write, ``WARP_LIVE``, ``IDLE_CYCLES``"
   ``csr_trap``, "trap record, overflow bit, clearing, and ``irq`` masked by ``IRQ_ENABLE``"
   ``reset_alone``, "transfers offered during reset are not taken, then a kernel runs"
   ``reset_first_cycle``, a launch beat and an APB read presented in the first cycle after reset. The beat must be held one cycle and then taken.
   ``reset_traffic``, "a reset in mid-kernel, then the kernel runs again and must complete correctly, with a launch beat and an APB read in the first cycle after the reset"
   ``nest_full``, "two full warps nest to exactly ``STACK_DEPTH`` entries, one thread leaving at each level, then unwind join by join"
   ``stack_overflow``, "32 threads diverge with both paths pushed at every branch until the stack overflows, and the trap record must match the model"
   ``barrier_exited``, "two workgroups of eight warps (four where ``NUM_WARPS`` is below 8) whose upper halves exit before the first barrier, a second barrier after the odd threads of warp 1 have exited, and each staying warp reading its partner's slow stores after each barrier"

The built-in kernels are written out by the testbench from its own sizes, so
they run at every build. Thread counts and the address stride of a warp follow
``WARP_WIDTH``, the overflow kernel has ``STACK_DEPTH`` / 2 + 1 branches (at
least ten), ``nest_full`` has ``STACK_DEPTH`` - 1, and every built-in kernel
keeps to registers ``r0`` to ``r15``. Each protocol-error test checks that the
transfer is dropped, that exactly the expected ``ERROR`` bit is set and raises
``irq``, and that writing the bit with one clears it and lowers ``irq``.

``dv/tests/tests.list`` holds the built-in tests and ``dv/tests/kernels.list``
the kernels, one name and seed per line, with an optional third field for the
build: ``r`` (the default), ``c``, ``two`` for the two-build testbench
(`Build and run`_), or a test build of ``dv/tests/builds.list``, which is a
shipped build with some parameters replaced (``c4`` is build C with four
collectors, ``g1`` build C with fetch groups of one warp). The key of an entry
is its name, then ``-SEED`` when the name is listed more than once on one
build, then ``-BUILD`` on every build but R. Every test is listed for build R
and for build C, except the kernels that need more than one fetch group
(``perf_group_move`` and the ``sched_`` kernels other than
``sched_ctrl_full_queue``), which run on build C and its test builds.

Kernels
~~~~~~~

.. csv-table::
   :header-rows: 1

   Kernel, Purpose
   "``alu_opcodes``, ``unit_opcodes``, ``branch_conditions``", "every ALU, MUL, SFU and LSU opcode and every branch condition"
   "``raw_chains``, ``war_waw``", "read-after-write chains, and writes right after reads of the same register"
   ``nodest_before_branch``, destination-less ALU results just before a branch (DR7)
   "``if_else``, ``uniform_in_divergent``", "divergence, and uniform branches inside a divergent path"
   "``nest_full_stack``, ``nest_overflow``", "nesting to exactly ``STACK_DEPTH`` entries, and one push past it"
   ``loop_divergent_exit``, threads leaving a loop in different iterations (DR3)
   ``held_credit_return``, one warp leaves both fetch credits held behind each of 160 uniform not-taken branches while fifteen one-row warps issue in nearly every cycle. ``gzws_ibuf_checker`` requires each held credit of a warp whose control flow has resolved to be granted within ``NUM_WARPS`` cycles (``a_release_within_turn``).
   ``base_reconverge``, "reconvergence to the base entry, then a PC equal to the old rpc (DR15)"
   "``exit_in_flight``, ``relaunch``", "exit with sub-warps still in flight (at least one sub-warp must be dispatched after its warp's STOP), and relaunch into a slot after an exit and after a trap with an instruction still in the fetch model (DR8)"
   ``store_load_conflict``, a store and a later load of one address with the store's reads delayed by bank conflicts (DR4)
   ``quarter_warps``, warps of 16 of 64 threads and early exits
   "``launch_interleave``, ``barrier_half_exited``", "interleaved workgroup headers (DR9, DR16), and a barrier after half the workgroup has exited, with stores read by other warps after it (DR5)"
   ``credit_exhaust``, ALU credits exhausted with dispatch stalled (DR1)
   ``sfu_starvation``, "a full warp among fifteen one-row warps on an SFU that takes a sub-warp every three cycles and answers after 120, so about 40 sub-warps would be in flight against 32 credits. ``warp_wait_limit`` (1000 cycles) fails the run if the full warp is never served (DR18)."
   ``single_thread``, "sub-warps with one active thread, from one-thread launches and from full warps narrowed to thread 37, on every unit"
   ``branch_flag_units``, "MULLO, POPC, SW and LW with the branch flag set, each result read at once, also on both paths of a divergent branch. Every result must be written, every tag must carry a clear branch bit, and the stream must go on at pc + 1 without a redirect."
   ``read_meets_write``, three-source reads with no dependence on the banks that other warps write back into on three units in every cycle they can
   ``same_cycle_writes``, "threads 0, 1 and 16 write ``r8`` in two sub-warps 32 times, from the ALU at latency 1 to 3 and from the MUL at 20 to 40, among full warps that keep the writeback ports busy, each write followed by readers of ``r8``. 24 launches share the 16 slots (DR20)."
   ``raw_held_lane``, "read-after-write chains on a packed sub-warp whose lanes sit in four banks, while other warps load the same banks, so a read can reach its wait bound and hold back one lane's write. Every lane of the dependent instruction must read the new value."
   ``lane_banks``, "packed sub-warps whose lanes read one register from different banks, among full warps writing into those banks"
   ``duplicate_last_record``, "the last record of each of 24 warps is presented twice, with relaunches into the freed slots. ``RECORD_IDLE_WARP`` is expected and every result must hold (DR22)."
   ``relaunch_traffic``, "28 launches of twelve initial registers each into 16 slots while the running warps write back from the ALU, MUL and SFU in every cycle they can. A register beat may wait at most 64 cycles (DR24)."
   "``random_dense``, ``random_mixed``, ``random_slow_units``, ``random_reset``", "random code on fixed seeds, dense bank traffic, slow units, reset"
   ``random_same_cycle``, "``random_mixed`` on its own seed with ``fetch_same_cycle`` set, so that credits throughout the kernel are spent in the cycle they are returned"
   ``random_sixteen``, "random code over every unit with nested divergence and loops on registers ``r0`` to ``r15``, in eight launches of 1, 16, 7, 20, 32 and then ``WARP_WIDTH`` threads, so it runs at every size of the sweep"
   "``perf_issue_full``, ``perf_issue_row``, ``perf_slot_use``", the three performance figures of the specification
   "``perf_issue_scattered``, ``perf_issue_scattered_check``", "the issue rate with quarter-full warps, one thread per lane column in a hashed row, on two sets of seeds"
   "``perf_seeds_full``, ``perf_seeds_row``, ``perf_seeds_scattered``", "``perf_issue_full``, ``perf_issue_row`` and ``perf_issue_scattered`` with the collect-latency median checked against 2 as well (`Issue-rate seed sets`_)"
   ``perf_collect_latency``, "the collect latency on the issue-rate stream with every other instruction destination-less, so writing records are taken on about half of the cycles"
   ``perf_group_move``, "warps 0 to 3 loop on slow loads read by the next instruction while warps 4 to 15 run the dependency-free stream, so the active fetch group must move"
   ``sched_overdue_in_place``, "build C, three seeds. Four full warps of the first fetch group keep a request in every cycle with the former queue mostly full, while warp 4 of the next group goes overdue at each of its instructions. It must be picked in place (``check_group_wait`` 96, ``GROUP_WAIT_LIMIT`` plus 32) and the group must not move off its busy members (``max_busy_group_moves`` 0)."
   ``sched_overdue_sfu``, "build C, three seeds. The same shape, with three of every eight instructions of the group on a slow SFU whose 32 credits run out, while warp 4, a full warp outside the group, runs mostly SFU instructions. It must reserve the SFU and be picked within ``check_group_wait`` 128, with ``warp_wait_limit`` 1000 and no move of the busy group (DR27)."
   ``sched_ctrl_full_queue``, "both builds, two seeds. 28 one-row launches in 16 slots, of which a quarter run the ALU stream, half loop on NOP and JMP, and a quarter exit after four control instructions, while every unit refuses dispatch in 85 % of cycles. The ALU warps must keep their turns (``warp_wait_limit`` 2000) (DR26)."
   ``sched_group_fallback``, "build C and test build ``g1``, two seeds each. Warp 0 alone holds the active group while twelve one-row warps run the stream from outside it. Every outside warp must be picked within 32 cycles of becoming ready (``check_group_wait`` 32), so the fallback level must serve them all in turn (DR30)."
   ``sched_trap_drain``, "build C, three seeds. Warp 0 issues four loads of 400 to 450 cycles and traps while the rest of its group waits on loads, and the next group runs short one-row work. The active group must move off warp 0's group while warp 0 drains (``min_stopped_group_moves`` 1) (DR31)."
   ``sm3_hash``, "every thread hashes its own message of one to four blocks with SM3, with padding, so the block loop diverges"

The SM3 kernel follows the SM3 algorithm introduction (sections 2 and 3) and
GB/T 32905-2016. ``scripts/gen_sm3_fixtures.sh`` writes the messages, their
lengths and the expected digests into ``dv/tests/fixtures``. The digests come
from ``openssl dgst -sm3``. Lengths sit at byte address 0x1000, messages at
0x10000, per-thread scratch at 0x20000 and digests at 0x40000.

The performance and random kernels take their common lines from the files
below. Each kernel keeps its own masks, loads, loop counts and figures.

.. csv-table::
   :header-rows: 1

   File in ``dv/tests/cases/common``, Content, Included by
   ``perf_warps.s``, "16 warps, random values in ``r1`` to ``r7``, no dispatch or writeback stalls", every ``perf_`` kernel
   ``alu_spread.s``, copies of the random values into ``r8`` to ``r29``, "``perf_issue_full``, ``perf_issue_scattered``, ``perf_collect_latency``, ``perf_group_move``"
   ``alu_stream.s``, "the loop body of 28 dependency-free two-source ALU instructions, from label ``stream``, into ``r32`` to ``r59``", "``perf_issue_full``, ``perf_issue_scattered``, ``perf_group_move``"
   ``random_warps.s``, random values in ``r1`` to ``r16`` and the per-thread memory pointers ``r60`` and ``r61``, every ``random_`` kernel

``perf_issue_row`` runs its own stream of the same kind on other registers,
and ``perf_collect_latency`` its own copy of ``alu_stream.s`` with every other
destination removed. The rate kernels follow ``perf_warps.s`` with
``.resident_warps 16``, so they launch 16 warps at the shipped builds and as
many as the build holds at a sweep point with fewer. ``perf_issue_full`` (and
``perf_seeds_full``, which includes it) sets ``.max_cycles`` to 65,000, so a
mutant that hangs the stream is stopped early.

Corner cases and reset
~~~~~~~~~~~~~~~~~~~~~~

The corner cases of the specification and its reset rules are covered by the
tests below, each of which runs on both builds.

.. csv-table::
   :header-rows: 1

   Case, Tests, Shown by
   a sub-warp with one active thread in variant C, "``single_thread``, ``nest_full_stack``, ``quarter_warps``", "``c_single_lane_subwarp``, and ``c_single_thread`` of the former proof"
   a read and a writeback on one bank in one cycle, "``read_meets_write``, ``store_load_conflict``", "``c_read_meets_write``, ``c_write_beats_read``, ``c_bound_read_beats_write``"
   a warp exiting while its sub-warps sit in collectors, ``exit_in_flight``, "``min_dispatch_after_stop`` at the ports, ``c_done_after_exit_in_collectors``"
   nesting to full stack depth, "``nest_full_stack``, and ``nest_overflow`` one entry past it", "``min_stack_depth`` in the model, ``c_stack_full``"
   a barrier after half the workgroup has exited, ``barrier_half_exited``, "``c_barrier_counts_exited``, ``c_barrier_wait_undrained``"
   reset alone, ``reset_alone``, transfers offered in reset are not taken
   reset in mid-traffic, "``reset_traffic``, ``random_reset``", the kernel runs again from the start and its results are checked
   an access in the first cycle after reset, "``reset_first_cycle`` (block idle), ``reset_traffic`` and ``random_reset`` (in mid-traffic)", "the launch beat is held one cycle and then taken, and the APB read returns ``ID``"

The block has one reset, so a reset alone is a reset of the whole block. The
upper half of each workgroup in ``barrier_half_exited`` exits before the first
barrier. Whether those warps complete before or after the lower half arrives
depends on the store latencies, but by the second barrier they have completed,
so that barrier counts exits that happened before any warp arrived.

Unit testbenches
----------------

The scoreboard, the reconvergence unit and the operand path have testbenches
of their own in ``dv/units``. Each drives the ports of its unit, keeps its own
model of the unit's rules, and ends with its pass and fail counts.
``make test`` runs the three on build R, and the operand testbench on build C
as well (``operand_c``).

.. csv-table::
   :header-rows: 1

   Test key, Unit, Cases
   ``scoreboard``, ``gzws_scoreboard``, "RAW, WAW and WAR blocking, a release arriving with its reader at the head, outstanding and owed record counts, long-latency waits, the clear at launch, random traffic and reset in mid-traffic"
   ``reconv``, "``gzws_reconv`` with its stack, barrier, merge and report modules", "nesting to ``STACK_DEPTH`` and the overflow trap, threads leaving a loop in different iterations, uniform branches inside divergent paths, exits on one path and while sub-warps drain, a return to the base entry followed by the old rpc, JMP and illegal instructions, a barrier after half the workgroup has exited, relaunch, random programs with barriers on fixed seeds, and reset in mid-traffic"
   "``operand``, ``operand_c``", "``gzws_operand`` with its collectors, bank arbiter and register file", "conflict-free, shared and same-bank reads, three sources, a refill in the cycle of the last return, a write on a read's bank below and at the read wait bound, random traffic with partial lanes and backpressure, reset in mid-traffic with a sub-warp offered in the first cycle after it, and the collect-latency and sub-warp-rate figures"

Coverage
--------

``make coverage`` reads the line, branch and cover-point data that the runs of
``make test`` leave, merges that of the unit testbenches and of builds R and C
(not the test builds or build ``two``), and prints ``FIGURE coverage_lines``,
``FIGURE coverage_branches`` and ``FIGURE cover_points`` with ``MET`` or
``MISSED``. The target is 90 % of lines and branches and every cover point
hit. It fails when a figure is below its target, when an exclusion in
``dv/coverage/exclusions`` no longer matches its line, when the data of a run
is missing, or when an RTL file or header with points has no row in the
report. The measured figures are given in the README.

Verilator gives a line point to each block of procedural statements and a
branch point to each if, else, case and ?: arm. A continuous assignment has no
line point and only its ?: arms count as branches, so most continuous
assignments are not measured. A point counts once per source position and
module, whatever the instance or build. Expression, toggle and FSM coverage
are not collected, and a generate branch that neither shipped build
elaborates has no points. A header's points are in its functions and count
once in every RTL module that includes it, and a module includes only the
bank functions it calls.

Cover points
~~~~~~~~~~~~

The test plan's cover points are ``cover property`` statements in the bound
checkers, clocked and disabled in reset. ``make coverage`` lists each point
with its count (cycles in which the condition held, over all instances and
runs) and the first runs that hit it, and lists the missed points before the
figure. The last column names the tests meant to reach each point.

.. csv-table::
   :header-rows: 1
   :widths: 24 18 36 22

   Name, Checker, What it shows, Aimed at by
   ``c_read_meets_write``, ``gzws_operand_checker``, a collector read is pending on a bank that a writeback writes in the same cycle, "``store_load_conflict``, ``operand``"
   ``c_read_wait_bound``, ``gzws_operand_checker``, a read has waited ``READ_WAIT_MAX`` cycles and is marked urgent, "``store_load_conflict``, ``operand``"
   ``c_urgent_read_holds_write``, ``gzws_write_slots_checker``, a write held in a slot waits because an urgent read holds its bank, ``raw_held_lane``
   ``c_record_held_slots_full``, ``gzws_writeback_checker``, a record waits on its port because a slot queue it needs is full, none in particular
   ``c_retire_same_cycle_completions``, ``gzws_writeback_checker``, two records of one port complete in the same cycle and retire one after the other (DR20), ``same_cycle_writes``
   ``c_launch_write_overdue``, ``gzws_write_slots_checker``, a launch register write goes ahead of slot writes after waiting ``LAUNCH_WAIT_LIMIT`` cycles (DR24), ``relaunch_traffic``
   ``c_credit_held``, ``gzws_ibuf_checker``, a warp holds a fetch credit behind unresolved control flow, "``perf_issue_row``, ``branchy``, ``relaunch_traffic``"
   ``c_credit_released``, ``gzws_ibuf_checker``, a held credit is returned after the warp resumes without a command, "``perf_issue_row``, ``branchy``, ``relaunch_traffic``, ``held_credit_return``"
   ``c_drop_with_credit_held``, ``gzws_ibuf_checker``, an instruction without a fetch credit is dropped while its warp holds a credit behind control flow, ``err_no_entry_held``
   ``c_refill_on_last_return``, ``gzws_collector_checker``, a collector is taken and refilled in the cycle its last words return (DR23), ``operand``
   ``c_bound_read_beats_write``, ``gzws_operand_checker``, a read that has lost ``READ_WAIT_MAX`` cycles to writes on its bank is granted and the writes wait, ``operand``
   ``c_write_beats_read``, ``gzws_operand_checker``, a read below its wait bound loses its bank to a write in the same cycle, ``operand``
   ``c_alloc_on_take``, ``gzws_operand_checker``, a collector is allocated in the cycle in which dispatch takes it (DR19), "``perf_issue_full``, ``operand``"
   ``c_single_lane_subwarp``, ``gzws_operand_checker``, a sub-warp with exactly one valid lane is allocated, "``quarter_warps``, ``loop_divergent_exit``"
   ``c_lsu_held_for_older``, ``gzws_dispatch_checker``, "a complete LSU collector waits behind an older, incomplete LSU collector of the same warp (DR4)", ``store_load_conflict``
   ``c_credit_refused``, ``gzws_scheduler_checker``, an eligible warp is refused for lack of unit credits (DR1), ``credit_exhaust``
   ``c_former_queue_full``, ``gzws_scheduler_checker``, the former queue holds ``FORMER_QUEUE_DEPTH`` instructions (DR1), ``credit_exhaust``
   ``c_queue_charged_full``, ``gzws_top_queue_charge_checker``, the scheduler has charged every former-queue entry while the queue holds at least one instruction (DR26), "``credit_exhaust``, ``sched_ctrl_full_queue``"
   ``c_reserve_holds_other``, ``gzws_scheduler_checker``, a warp with enough credits is refused because its unit is reserved for another warp (DR18), "``credit_exhaust``, ``perf_issue_full``"
   ``c_reserve_served``, ``gzws_scheduler_checker``, the warp holding a reservation is picked (DR18), "``credit_exhaust``, ``perf_issue_full``"
   ``c_header_interleaved``, ``gzws_launch_checker``, a header of another workgroup is dropped while one is partly launched (DR16), "``err_interleaved``, ``launch_interleave``"
   ``c_header_waits_for_slots``, ``gzws_launch_checker``, the first header of a workgroup waits on the port for free slots (DR9), ``launch_interleave``
   ``c_stack_full``, ``gzws_reconv_checker``, a stack holds ``STACK_DEPTH`` entries, "``nest_full_stack``, ``reconv``"
   ``c_overflow_trap``, ``gzws_reconv_checker``, a stack-overflow trap is reported, "``nest_overflow``, ``csr_trap``"
   ``c_uniform_taken``, ``gzws_reconv_checker``, "a branch resolves with every active thread taken, so nothing is pushed", "``uniform_in_divergent``, ``reconv``"
   ``c_pop_deferred``, ``gzws_reconv_checker``, "the buffer head is at the top rpc while a branch of the warp is still pending, so the pop waits (DR3)", "``loop_divergent_exit``, ``reconv``"
   ``c_barrier_wait_undrained``, ``gzws_reconv_checker``, a warp waits at a barrier before its own sub-warps have drained (DR5), ``barrier_half_exited``
   ``c_barrier_counts_exited``, ``gzws_reconv_checker``, a barrier opens with at least one completed warp of the workgroup counted, "``barrier_half_exited``, ``reconv``"
   ``c_done_after_exit_in_collectors``, ``gzws_top_checker``, a warp completes that still had sub-warps in collectors when it issued its EXIT, ``exit_in_flight``
   ``c_nodest_record_in_branch``, ``gzws_top_checker``, a destination-less ALU record arrives while branch records of the same warp are still owed (DR7), ``nodest_before_branch``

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

A failing bound assertion ends the run at once with a non-zero exit status,
without the test's last line or the end-of-run figures. A run whose events run
out before the test ends prints ``FAIL: simulation stopped before the test
ended``. The plusarg ``+assert_off`` turns the bound assertions off for
diagnosis, and no listed test uses it.

The testbench takes every size, the variant and the wait limits from the
parameters of ``tb_gzws_top``, named as in the parameter table of the
interface specification, and passes them to ``gzws_top``. Their defaults are
build R's values, and build C adds ``-GVARIANT=1 -GNUM_COLLECTORS=8
-GGROUP_SIZE=4`` (``GZWS_PARAMS_c`` in ``rtl/gzws_params.mk``). The classes of
the testbench and the model take the sizes and the variant as one
``config_t`` parameter, from which ``gzws_ref_types`` derives every sized
record. ``tb_gzws_two_builds`` holds a build R and a build C instance of
``tb_gzws_top``, each with its own DUT and models, runs the test named by the
plusargs on both at once and passes when both pass. ``make test`` runs
``basic`` (seed 1) and ``random_mixed`` (seed 23) on it, keyed ``basic-two``
and ``random_mixed-two``.

``scripts/sim_build.sh`` compiles the generated C++ at -O1 and the
constructor files at -O0, with a precompiled copy of the common header for
each level. The file that holds the initial block of ``tb_gzws_top`` is also
compiled at -O0, because Verilator inlines every task it calls into one
coroutine of about 55,000 lines, on which gcc at -O1 takes minutes and more
than 2 GB, and it runs once per test. ccache runs in depend mode
(``CCACHE_DEPEND``). Every build log (``build/sim/*/build.log``) ends with the
processor time of the build, and every test log with Verilator's ``cpu`` line.

Parameter sweep
---------------

``make sweep`` builds the top-level testbench at each point of
``dv/tests/sweep.list`` (``build/sim/top-VARIANT-sweep-NAME``, the sizes and
variant given as parameters of ``tb_gzws_top``) and runs the point's tests on
each variant named for it, ``SWEEP_JOBS`` at a time (2 by default), outside
CI. A run is keyed ``sweep/NAME-VARIANT/TEST`` under ``build/test``. The
target prints one line per point and variant with the failing runs and the
issue rates of the rate kernels, and fails when a run fails that
``dv/tests/known_failing.list`` does not name. ``SWEEP_POINTS`` and
``SWEEP_TESTS`` select points and tests (a kernel without ``kernel/``).

The points together reach both ends of every range on both variants, in the
points ``min`` and ``max``, and the corner shapes below. ROWS is
``WARP_WIDTH`` / ``NUM_LANES``.

.. csv-table:: Sweep points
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
``rtl/gzws_lint.vlt``, and slang, with the point's parameters), the
testbench's built-in tests (``basic``, ``branchy`` on seed 7, the seven
``err_*`` tests with ``err_interleaved`` on seed 3, and ``csr_basic``,
``csr_counters`` and ``csr_trap``), the corner cases ``nest_full``,
``stack_overflow`` and ``barrier_exited``, the kernel ``random_sixteen``
(seed 23), and ``reset_alone``, ``reset_first_cycle`` and ``reset_traffic``
(seed 5). The points with 64 or more registers and warps of 64 or more threads
also run ``loop_divergent_exit`` (seed 11) and ``if_else`` (seed 7), and those
of them with eight or more warps ``random_mixed`` (seed 23), because these
kernels name ``r60`` to ``r63``, launch 64-thread warps, and ``random_mixed``
puts its eight launches in one workgroup. ``two_banks`` and ``eight_warps``
also run the rate set, ``perf_issue_full`` (seed 28), ``perf_issue_row``
(seed 29) and ``perf_collect_latency`` (seed 33), and ``eight_warps`` runs
``perf_issue_scattered`` (seed 32) as well. ``sm3_hash`` is not run in the
sweep, because its fixtures hold 128 messages (two warps only at
``WARP_WIDTH`` = 64) and it names ``r0`` to ``r49``.

The specification's issue-rate and collect-latency targets apply at
``eight_warps`` only, the one point with eight or more warps, four banks and
four collectors that has the 64 registers the rate kernels name.

The table gives one run of ``make sweep`` with ``SWEEP_JOBS=3`` on commit
b56add8, whose issue-stage RTL is that of release 3.0, in which every point
and variant was built and every test run. The sweep has not been run on the
current RTL. It took 26 min 38 s of wall time and 56 min of
processor time.

.. csv-table:: Sweep results (``make sweep``)
   :header-rows: 1

   Point, Variant, Passed, Failed, Known failing
   ``min``, R, 20, 0, 0
   ``min``, C, 20, 0, 0
   ``max``, R, 23, 0, 0
   ``max``, C, 23, 0, 0
   ``one_row``, R, 20, 0, 0
   ``one_row``, C, 20, 0, 0
   ``sixteen_rows``, R, 23, 0, 0
   ``sixteen_rows``, C, 23, 0, 0
   ``odd_sizes``, C, 23, 0, 0
   ``two_banks``, R, 23, 0, 3
   ``two_banks``, C, 23, 0, 3
   ``eight_rows``, C, 20, 0, 0
   ``wide_lanes``, R, 22, 0, 0
   ``wide_lanes``, C, 22, 0, 0
   ``eight_warps``, R, 27, 0, 0
   ``eight_warps``, C, 27, 0, 0

At ``two_banks`` a two-source stream needs three accesses on two single-port
banks, which bounds its rate at 0.67 (0.8 for ``perf_collect_latency``, in
which half of the instructions write). The three rate kernels are therefore
known failures there, with the same figures on both variants: issue rates of
0.656 (``perf_issue_full``), 0.629 (``perf_issue_row``) and 0.764
(``perf_collect_latency``). ``perf_issue_row`` also misses its 99th-percentile
check of 6 with 9, and ``perf_collect_latency``, with writing records in 40 %
of the cycles, misses its median check of 2 with 4 (99th percentile 6).
``perf_issue_full`` gives a median of 5 and a 99th percentile of 6, at its
check. The specification sets none of these limits at two banks.

.. csv-table:: Rate kernels at ``eight_warps`` (``make sweep SWEEP_POINTS=eight_warps``)
   :header-rows: 1

   Kernel, Variant, Seed, Issue rate, Collect-latency median, 99th percentile
   ``perf_issue_full``, "R, C", 28, 0.9980, 2, 4
   ``perf_issue_row``, "R, C", 29, 0.9475, 2, 5
   ``perf_issue_scattered``, R, 32, 0.9967, 1, 3
   ``perf_issue_scattered``, C, 32, 0.9153, 3, 5
   ``perf_collect_latency``, "R, C", 33, 0.9977, 1, 4

The rate kernels launch 8 warps at ``eight_warps``, the smallest configuration
at which the specification states the issue-rate and collect-latency targets,
and every run meets 0.9. ``perf_collect_latency`` takes writing records in
52 % of the cycles and meets the collect-latency target with a median of 1 and
a 99th percentile of 4. Full and one-row masks give the same figures on both
variants, because the point gives both the same collectors and fetch groups,
and with these masks every lane of a sub-warp carries the same row in either
packing. The median of 3 of the scattered masks on variant C is at full
writeback load.

Issue-rate seed sets
--------------------

The specification's issue-rate target must hold on every seed, so
``make perf-seeds`` runs ``perf_seeds_full``, ``perf_seeds_row`` and
``perf_seeds_scattered`` on seeds 32 to 41 on build R, build C and build
``c4`` (build C with four collectors, the count at which the issue-rate
target is stated), outside CI. Each run fails when its issue rate is below
0.9, its collect-latency median is above 2 or its 99th percentile is above 6.
The streams run at full writeback load, so the median check is stricter than
the specification's latency target, which is stated at half load. The target
prints the lowest, median and highest figure of each stream and build over the
ten seeds, and fails when a run fails that ``dv/tests/known_failing.list``
does not name. Runs that are not list entries are keyed as entries of the
lists would be, and ``PERF_KERNELS``, ``PERF_BUILDS`` and ``PERF_SEEDS``
select a part of the sets. ``make test`` runs seed 32 of each set.

.. csv-table:: Lowest, median and highest figure over seeds 32 to 41 (``make perf-seeds``)
   :header-rows: 1

   Stream, Build, Issue rate, Collect-latency median, 99th percentile, Known failures
   full masks, R, "0.9991, 0.9994, 0.9996", "2, 2, 2", "4, 4, 4", 0
   full masks, C, "0.9991, 0.9995, 0.9996", "2, 2, 2", "4, 4, 4", 0
   full masks, ``c4``, "0.9989, 0.9994, 0.9996", "2, 2, 2", "4, 4, 4", 0
   one-row masks, R, "0.9595, 0.9641, 0.9785", "2, 2, 3", "5, 5, 5", 3
   one-row masks, C, "0.9548, 0.9642, 0.9663", "2, 2, 3", "5, 5, 5", 3
   one-row masks, ``c4``, "0.9595, 0.9636, 0.9670", "2, 2, 2", "5, 5, 5", 0
   scattered masks, R, "0.9980, 0.9983, 0.9985", "1, 1, 1", "3, 3, 3", 0
   scattered masks, C, "0.9407, 0.9473, 0.9554", "4, 4, 4", "5, 5, 5", 10
   scattered masks, ``c4``, "0.9350, 0.9402, 0.9430", "3, 3, 3", "5, 5, 5", 10

Every run meets the issue-rate target and the 99th-percentile check. The
known failures are the runs whose collect-latency median at full writeback
load is above 2, each listed in ``dv/tests/known_failing.list`` with its
figures. A shorter read wait bound than the shipped ``READ_WAIT_MAX`` of 3
would lower that median at a cost in issue rate, because urgent reads then
hold back the launch writes and the writes whose retirement returns credits.

Fetch-group sizes
-----------------

``make perf-groups`` builds build C at fetch-group sizes 1, 2, 4 and 16
(``GROUP_SIZES``) and runs ``perf_issue_full``, ``perf_issue_row``,
``perf_issue_scattered`` and ``perf_group_move`` at each size on seed 28,
outside CI. It prints the issue rate, the cycles without a pick while a
pickable warp waited, and the longest wait of a warp from ready outside the
active group to its pick, and it fails when a run misses a target or a figure
is missing, unless ``dv/tests/known_failing.list`` names its key
(``KERNEL-c-gSIZE``).

.. csv-table:: Build C at each fetch-group size, seed 28 (``make perf-groups``)
   :header-rows: 1

   Kernel, Group size, Issue rate, Cycles idle with a pickable warp, Longest wait outside the active group
   ``perf_issue_full``, "1, 2, 4, 16", "0.999, 0.999, 0.999, 1.000", "15, 20, 22, 100", "68, 72, 70, none"
   ``perf_issue_row``, "1, 2, 4, 16", "0.961, 0.958, 0.958, 0.958", "0, 0, 0, 0", "24, 17, 20, none"
   ``perf_issue_scattered``, "1, 2, 4, 16", "0.951, 0.945, 0.947, 0.947", "3, 0, 5, 0", "27, 32, 67, none"
   ``perf_group_move``, "1, 2, 4, 16", "0.982, 0.982, 0.981, 0.982", "100, 54, 84, 85", "64, 69, 67, none"

Every run passed. At a group size of 16 every warp is in the one group, so no
warp waits outside it.

CI
--

``.ci/run`` runs ``make lint``, ``make elab`` and ``make formal`` beside
``make test``, then ``make coverage`` and ``make mutants`` in that order, and
prints the wall and processor time of each stage. The processor time of a
stage, of a formal file and of a mutant is read from the children's line of
the shell's ``times`` by one function of ``scripts/run_results.sh``, in whole
seconds. A line that it cannot read fails the formal file, leaves the mutant's
row out of ``build/mutants/seconds.tsv`` and shows the stage's processor time
as unknown, so it is never taken as zero.

The table gives a clean ``.ci/run`` of commit 2bcc189 on 6 jobs
(``CI_JOBS=6``), in a fresh clone with an empty ``HOME``, on a machine that
ran a layout beside it. Every stage of both blocks passed, in 1,435 s of wall
time and 5,854 s of processor time, against the aim of half an hour and the
target of 7,000 s. The lint stage starts together with the builds of the elab,
formal and test stages, which lengthens its wall time.

.. csv-table:: Clean CI run (``.ci/run``)
   :header-rows: 1

   Stage, Wall time, Processor time
   ``make lint``, 91 s, 22 s
   "``make elab`` (builds R and C, the two-instance netlist, the load-store unit and the cluster)", 375 s, 305 s
   ``make formal``, 659 s, 611 s
   "``make test`` (236 runs, 4 known failures)", 942 s, "2,824 s"
   ``make coverage``, 6 s, 4 s
   ``make mutants``, 487 s, "2,088 s"

Formal proofs
-------------

``make formal`` runs every ``.sby`` file in ``dv/formal`` with SymbiYosys, one
file after another in name order, with at most two solver processes at once
(``FORMAL_JOBS``). It fails on any task that does not pass, an undecided or
timed-out one included, unless ``dv/tests/known_failing.list`` names the file,
and prints the wall and processor time of each file and their sum. The
harnesses are built at the reduced size of ``dv/formal/sizes.f``: 4 warps of
8 threads on 4 lanes, 2 banks, 2 collectors, 16 registers and a stack depth
of 8. Each property is asserted as an immediate assertion in the harness for
the proof, and on the same condition signals as concurrent SVA in a bound
checker (``gzws_top_formal_checker`` and the checkers named below), which
runs in every top-level test.

Every property is proved unbounded. A ``prove`` task is a k-induction with the
``smtbmc`` engine or a property-directed reachability run (``abc pdr``), and
each ``cover`` task must reach every cover statement of its harness, so that
the cases the proof is about are shown to occur. The scheduler's pick-round
lemma is checked by ``abc bmc3`` from every state that meets the proved
invariants, which makes it unbounded too. The hazard tasks use ``bitwuzla``,
because ``yices`` does not decide their induction step within five minutes,
and the scheduler cover tasks other than ``cover_free`` use ``boolector``,
which reaches the same covers in less processor time than ``yices``.

.. csv-table::
   :header-rows: 1
   :widths: 34 20 20 26

   Property, Harness and task, Mode and depth, "Covers reached (cover task, step)"
   "every active thread is emitted exactly once, in exactly *k* sub-warps, *k* being the number of non-empty rows (variant R)", "``gzws_former``, ``r_prove``", "unbounded, induction depth 10", "``c_subwarps`` for *k* = 1 (4) and *k* = 2 (5), ``c_single_thread`` (4), ``c_full_warp`` (5), ``c_behind_full_queue`` (11), in ``r_cover``"
   "column packing: every active thread exactly once, in exactly as many sub-warps as the fullest column has threads (variant C)", "``gzws_former``, ``c_prove``", "unbounded, induction depth 10", "``c_subwarps`` for *k* = 1 (4) and *k* = 2 (5), ``c_single_thread`` (4), ``c_rows_packed`` (4), ``c_full_warp`` (5), ``c_behind_full_queue`` (11), in ``c_cover``"
   RAW and WAW at the pick and at issue: no source or destination of the instruction has a pending write (variants R and C), "``gzws_hazard``, ``r_prove``, ``c_prove``", "unbounded, induction depth 2", "``c_raw_pick`` (7), ``c_waw_pick`` (7), in ``r_cover`` and ``c_cover``"
   RAW at a collector: no source of an allocated sub-warp is owed a write by an earlier instruction (variants R and C), "``gzws_hazard``, ``r_prove``, ``c_prove``", "unbounded, induction depth 2", ``c_raw_collect`` (11)
   WAR at the pick: the destination is not a source that an older instruction of the warp has yet to read (variants R and C), "``gzws_hazard``, ``r_prove``, ``c_prove``", "unbounded, induction depth 2", ``c_war_pick`` (10)
   "WAR at a collector: when the first sub-warp of an instruction is allocated, no collector still has its destination unread (variants R and C)", "``gzws_hazard``, ``r_prove``, ``c_prove``", "unbounded, induction depth 2", ``c_war_collect`` (14)
   "every valid lane of every source of a sub-warp is read exactly once, from bank (register + warp + row) mod ``NUM_BANKS`` of its own row at address {warp, row, register / ``NUM_BANKS``}, with no write on that bank in the same cycle, and a complete collector holds the words those reads returned (variants R and C)", ``gzws_operand``, "unbounded on both variants, the reads by ``abc pdr`` (``place_r``, ``place_c``) and the words held by k-induction of depth 3 (``data_r``, ``data_c``)", "three sources, a shared source, refill on take, rows differing by lane (C), all by step 10"
   "a collector is complete within ``READ_WAIT_MAX`` + ``NUM_COLLECTORS`` x ``NUM_SOURCES`` - 1 cycles of its allocation (8 at the proof size), and is never reallocated while it holds a sub-warp (variants R and C)", "``gzws_operand``, ``progress_r``, ``progress_c``", unbounded (``abc pdr``), a completion one cycle short of the bound
   "the mask of a stack level when the warp returns to it equals the mask at the divergence that made it a reconvergence entry, less the threads that exited in between, and the active mask never holds an exited thread", "``gzws_reconv``, ``prove``", "unbounded, induction depth 3", "``c_returned`` (15), ``c_returned_after_exit`` (16), ``c_returned_nested`` (21), in ``cover``"
   "a ready warp is picked within the wait bound of the interface specification (section Scheduler wait bound), 140 cycles at the proof size with *B* = *Q* = 2, at fetch groups of 2, 1 and 4 warps", "``gzws_scheduler_wait``, ``bound``, ``bound_g1``, ``bound_g4``", "unbounded, induction depth 3, with the round lemma assumed", "``c_overdue_picked`` (6), ``c_full_while_overdue`` (6), ``c_reserve_served`` (25), ``c_every_phase`` (26), in ``cover`` of ``gzws_scheduler``, all four in ``cover_g1`` and the last two in ``cover_g4``, and ``c_two_reservations`` (1) in ``cover_free``"
   "round lemma: a warp requesting in the priority set is picked within a round, (``NUM_WARPS`` + 1)(*Q* + 1) cycles", "``gzws_scheduler_wait``, ``round``, ``round_g1``, ``round_g4``", "unbounded, ``abc bmc3`` to depth 26 from every state that meets the scheduler invariants", (the covers above)
   "the scheduler invariants: counter ranges, the reservation against the starving warps, the unit masks and the age order, both round-robin masks, the held winner, the active group, and the harness's held heads against the wait counters", "``gzws_scheduler``, ``invariants``, and ``gzws_scheduler_wait``, ``invariants_g1``, ``invariants_g4``", "unbounded, induction depth 4", (the covers above)

.. csv-table:: Formal results (``make formal`` in the CI run of commit f4fdb84, on an 8-core machine shared with the test stage and a layout run)
   :header-rows: 1

   File, Tasks, Result, Wall time, Processor time
   ``gzws_former``, "``r_prove``, ``c_prove``, ``r_cover``, ``c_cover``", pass, 49 s, 31 s
   ``gzws_hazard``, "``r_prove``, ``c_prove``, ``r_cover``, ``c_cover``", pass, 259 s, 213 s
   ``gzws_operand``, "``place_r``, ``data_r``, ``progress_r``, ``place_c``, ``data_c``, ``progress_c``, ``cover_r``, ``cover_c``", pass, 77 s, 65 s
   ``gzws_reconv``, "``prove``, ``cover``", pass, 151 s, 62 s
   ``gzws_scheduler``, "``invariants``, ``cover``", pass, 126 s, 66 s
   ``gzws_scheduler_wait``, all 11 tasks, pass, 93 s, 128 s
   all files, , pass, , 565 s

Former and hazards
~~~~~~~~~~~~~~~~~~

The hazard harness runs on both variants. The scheduler and scoreboard do not
depend on the variant, and the harness takes *k* from the variant's packing, so
the variant C tasks check the same hazard logic behind column-packed
sub-warps.

``c_subwarps`` is reached when the last sub-warp of the watched instruction
is allocated after exactly *k* sub-warps, for every *k* from 1 to ``ROWS``.
``c_single_thread`` is an instruction with one active thread, and
``c_rows_packed`` a variant C sub-warp whose lanes carry different rows.
``c_behind_full_queue`` is an instruction of two sub-warps issued behind three
queued instructions, a busy working register and a stalled output, the longest
wait in the former. Each hazard cover follows one instruction that the named
hazard held at the buffer head or before a collector, so each proof is shown
to cover a dependent pair.

Both harnesses watch one instruction at a time, chosen by a free input at
issue, and identify its sub-warps by counting the sub-warps still owed by the
instructions ahead of it. The invariants that make the properties inductive
are stated in ``dv/formal/gzws_former_lemmas.svh`` and in the hazard harness
and proved with them. The former queue holds a contiguous run of entries that
the scheduler counts exactly, and the sub-warps owed equal the sum of *k* over
the output register, the working register and the queue. The watched
instruction sits in its queue slot, the working register or the output
register with its remaining threads and count, its sources and the sub-warps
ahead of it. The checker's pending and unread counts of the observed register
equal the scoreboard's (at most ``ROWS``) and the reads the former still
owes, and the scheduler's record of the last pick matches the instruction in
S1.

The hazard properties are kept per register in the checker, and the harness
checks them for one warp and register chosen freely in the first cycle, which
stands for every warp and register because no check of one register depends
on another. The harness assumes that a buffer head is held until it is popped
or flushed, that masks are never empty with *k* the variant's sub-warp count,
that releases come only for issued and unreleased writes, at most one per
register per cycle, and that credits return only while charged. Its modelled
collectors report their unread sources until a free input reads them. Launch,
records without a write and the count of records taken by writeback are tied
off. In simulation the checker takes the unread sources from ``gzws_operand``
as they are reported to the scoreboard.

Operand path
~~~~~~~~~~~~

The operand, reconvergence and wait-bound properties are computed by their own
bound checkers (``gzws_operand_rows_checker``, ``gzws_reconv_mask_checker``
and ``gzws_scheduler_bound_checker``), which are bound into their units in
every top-level test, and the harnesses assert the same condition signals.

The operand harness drives the ports of ``gzws_operand``. Sub-warps have at
least one valid lane, and in variant R all lanes carry one row. Dispatch takes
only complete collectors, and writes keep off banks that an urgent read holds,
as ``gzws_operand_checker`` asserts of dispatch and writeback. The register
banks are replaced by ``dv/formal/gzws_ram_1rw_free.sv``, which stores
nothing and returns a free bit in bit 0 of every read, so the proof checks
which bank and address each word comes from rather than what the banks hold.
Writes may come in any cycle to any lane, bank and address.

The completion bound follows from the urgent reads. Two cycles after an
allocation, every read of an older collector that is still pending has waited
``READ_WAIT_MAX`` cycles, and a cycle later so have those of the new
sub-warp. An urgent read wins over writes, so from then on each cycle grants
one read on the bank, the oldest first, until the last read of the collector
is granted. At most ``NUM_COLLECTORS`` x ``NUM_SOURCES`` reads are granted in
that time, and the collector is complete in the cycle its last word returns.

The words held are proved by k-induction with invariants asserted in the
harness for every busy collector: its fields and source leaders equal the
checker's record of the sub-warp, each needed read of a leading source is
exactly one of pending, returning or arrived, a shared source arrives with its
leader, a collector has no read pending or returning for a source, lane or
slice it does not need, the bank of every needed read is that of its own
row, and an arrived word equals the word the checker sampled. An idle
collector has nothing pending or returning.

Reconvergence
~~~~~~~~~~~~~

The reconvergence harness checks one stack level, chosen freely as a warp and
a depth in the first cycle, so every level is covered. The stack RAM is
replaced by ``dv/formal/gzws_ram_1rw_tracked.sv``, which keeps only the word at
that level's address and returns free data for every other address, so the
other levels of the stack may hold anything. The scheduler is modeled: a warp
is issued only if it was ready in the previous cycle and not issued then, with
its current sub-warp count. Branch records arrive only for a warp with a branch
pending and records owed, with any lanes and taken bits. Launches go to idle
slots with a non-empty mask, and only the watched slot and the one after it
are launched. Buffer heads carry any PC.

The proof is a k-induction of depth 3. Its invariants (labels ``l_*``) state
that every warp is in a defined state with a depth of 1 to ``STACK_DEPTH``
while live and of 2 or more when it pops, that the overflow flag of a pending
branch matches the depth and a stack write has room for every entry, that the
checker's exited mask equals the unit's own, that a warp has at most one stack
read in flight, of the level below its top, and that every stack access stays
inside the region of its warp. Once the divergence of the watched level is
recorded, the warp stays deeper than that level apart from the two write
states of that divergence, the reconvergence entry is written with the
recorded mask and kept, and a read of that word for a pop to the level
carries the recorded mask.

Scheduler wait bound
~~~~~~~~~~~~~~~~~~~~

The scheduler harness (``gzws_scheduler_formal``) drives the ports of
``gzws_scheduler`` at the proof size with fetch groups of 2 warps, and the
tasks ending in ``_g1`` and ``_g4`` repeat it with groups of 1 and 4 warps.
``GROUP_WAIT_LIMIT`` and ``CREDIT_WAIT_LIMIT`` are 4 and 2 (64 and 16 in the
shipped builds), and the environment bounds *B* and *Q* are 2 and 2, set by
the defines ``GZWS_RETURN_BOUND`` and ``GZWS_POP_BOUND`` because the checker
that uses them is bound into every ``gzws_scheduler`` and a bind cannot take a
parameter of the harness. The counters are sized from the same parameters, so
the proof checks the same logic with shorter counts. At these sizes a pick
round *P* is 15 cycles, a reservation *T* 19 and the wait bound 140 cycles.

The harness assumes that a ready warp stays ready with the same head and
sub-warp count until it is picked and is then neither waiting on a
long-latency result, at a barrier nor stopped, that credits come back only
while charged and the queue pops only while it holds entries, that a unit
with charged credits returns one in every *B* cycles and a full queue pops in
every *Q* cycles (the gap counters of ``gzws_scheduler_bound_checker``), and
that no warp is launched. One watched warp is chosen freely in the first
cycle.

The bound is proved by phases, as derived in the microarchitecture document
(``doc/design.rst``, section Wait bound), in three steps with no circular
assumption:

#. The ``invariants`` tasks prove by k-induction that every reachable state
   meets the scheduler invariants (labels ``l_*``): counters in range, a warp
   starving exactly when its refused count is at ``CREDIT_WAIT_LIMIT`` and
   then eligible and held, both round-robin masks all ones above one position,
   the active members those of the active group, a held winner eligible with
   a unit head, each reservation held by a starving warp with a head for that
   unit or by the warp picked in the previous cycle, the unit masks following
   the reservations, and the age order of the starving warps strict and total.
#. The ``round`` tasks prove the pick-round lemma (``s_round``): every run of
   cycles in which a warp requests in the priority set without a pick is
   shorter than a round. They start without a reset from any state that meets
   the invariants, assumed in every cycle, and check to depth 26, past the
   step at which a run one cycle too long would show.
#. The ``bound`` tasks assume the lemma and prove by k-induction from reset
   the wait bound with the invariants of the phase counts (labels ``m_*``).
   The wait is the sum of the phase counts: at most 2 cycles before
   eligibility, the cycles outside the set at most the group wait count, the
   cycles in the set at most one round per refused cycle plus the current run,
   each holder's short cycles bounded by its credit returns and then a run,
   and the starving cycles at most *T* + 3 for every older starving warp of
   the unit already served plus the current reservation, with fewer than
   ``NUM_WARPS`` such warps.

The covers reach an overdue warp picked in place outside the active group, a
full former queue while a warp is overdue, a reservation holder picked, and a
pick of the watched warp after a wait that passed through the set, the
starving phase and the reservation. The overdue cases need more than one
group. Two reservations at once are not reached from reset within 27 steps,
so ``cover_free`` starts from a state that meets the invariants.

The bound checker asserts the same bound in every top-level test of both
builds. The testbench meets no fixed *B* or *Q*, so for each wait the checker
takes the widest credit-return gap of the warp's own unit and the widest
full-queue gap seen during that wait. At the end of each test it prints
``FIGURE sched_wait=W bound=X`` for the longest wait with ``MET`` or
``MISSED``, and a wait past its bound fails ``a_wait_bound`` and the test.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The faults below were each applied by hand to a copy of the tree, on an
earlier RTL, to show that the proofs and the wait checks are not vacuous. No
target reruns them.

.. csv-table::
   :header-rows: 1

   Fault, Run, Failure
   one thread dropped from the former's remaining mask, ``gzws_former`` ``r_prove``, ``a_owed_total`` at step 4
   the WAR term removed from the scoreboard's hazard check, bounded run of the hazard harness, ``a_hazard_war_pick`` at step 6
   ``~bank_q`` in place of ``bank_q`` in the collector's forwarded word, "``gzws_operand`` ``data_c``, and a bounded run", "induction step on ``l_words``, and ``a_read_data`` at step 3"
   a popped entry keeping its exited threads, "``gzws_reconv`` ``prove``, and a bounded run at depth 22", "induction step on ``a_mask_exited``, and the same at step 16"
   the reconvergence entry written with the not-taken threads only, "``gzws_reconv`` ``prove``, and a bounded run", "induction step on ``l_tracked_write``, and the same at step 10"
   the ``round`` lemma one cycle shorter, ``gzws_scheduler_wait`` ``round``, "fails at step 14, the full queue turning back every winner for two cycles before each pick, so the lemma is tight at the proof size"
   overdue warps left out of the priority set, ``gzws_scheduler_wait`` ``bound``, induction step on the count of cycles outside the set
   the bound checker's bound cut to 20 cycles, ``credit_exhaust`` on build R, ``a_wait_bound`` at clock 1975
   no unit ever reserved for a waiting warp (``reserve_valid_d[unit]`` set to ``1'b0`` in ``rtl/gzws_scheduler.sv``), "``sfu_starvation`` on build R, seed 19", "the testbench's wait bound at cycle 1694, the full warp at its first SFU instruction after 1001 cycles"

Mutants
-------

The mutants in ``dv/mutants/mutants.tsv`` are one-line faults, each applied to
a copy of the tree and run against the test named in its row by
``make mutants``, which reports the build and run processor time of every row
in ``build/mutants/seconds.tsv``. ``dv/mutants/README.md`` describes the draw,
the run and the outcomes, and the outcome counts of the last run are given in
the README. The first 30 rows were drawn across the units, half of them in
control logic. Later draws with ``--since`` added M031 to M037 on the write
slots and on the lines of the writeback unit and the collector that changed
with the forwarded operand path, and M038 to M049 on the lines of every unit
changed since, which fell on the four files split out of the reconvergence
unit and on its stack. The table holds 25 control rows of 49.

Rows whose text has left its file are marked gone and are not run (M012, M033,
and M022 to M025, whose lines moved when the reconvergence unit was split).
The text of M021 stands at two lines of ``gzws_reconv.sv``, and the row was
moved by hand to the one in the warp state machine, where it was drawn. M031
hangs ``perf_issue_full-c`` and is killed by the kernel's cycle watchdog, so
its cost follows the ``.max_cycles`` of that kernel.

.. csv-table:: Rows M031 to M049 and the check that catches each
   :header-rows: 1
   :widths: 8 42 20 30

   Row, Fault, Test, Caught by
   M031, "the slot push of slice 0 never cleared, so it sticks once set", ``perf_issue_full-c``, "the cycle watchdog, with no warp done"
   M032, "a slot queue filled by every record that needs it, taken or not", ``perf_issue_full-c``, "the writeback checker, a bank write matching no taken record"
   M033, the launch write wait never cleared, ``perf_issue_scattered``, gone
   M034, every written record needs every bank of its slices, ``random_mixed``, "the writeback checker, a bank write matching no taken record"
   M035, a port's retirement tail moved by the next port's acceptance, ``perf_issue_scattered``, ``a_credit_return_charged``
   M036, forwarded read data given to the next source, ``operand``, the operand compare against the model
   M037, operands zeroed on the valid lanes instead of the invalid ones, ``operand``, the operand compare against the model
   M038, taken bits set for every thread outside the record, ``random_mixed``, "the dispatch compare against the model, a sub-warp that matches no expected sub-warp"
   M039, the branch record stage set valid by reset, ``reconv``, ``merge_stage_pending``
   M040, the warp of each trap record given to the next warp's record, ``reconv``, the trap compare against the model
   M041, the workgroup of a started warp stored for the next warp, ``reconv``, the completion compare against the model
   M042, a warp's trap recorded from the next warp's trap, ``reconv``, the trap compare against the model
   M043, the warp of each stack access given to the next warp's access, ``reconv``, "the testbench's hang check, a warp still busy at the cycle limit"
   M044, the stack read stage set valid by reset, ``reconv``, ``stack_read_return``
   M045, the output of every round-robin pick set valid by reset, ``reconv``, ``done_once``
   M046, the payload register of every round-robin pick set to ones at reset, ``reconv``, "survives, waived"
   M047, the payload of the next requester registered for the granted one, ``reconv``, ``a_pick_payload``
   M048, the sub-warp count of variant C used in variant R, ``reconv``, the sub-warp count compare against the model
   M049, a row counted when it is not full instead of when it is not empty, ``reconv``, the sub-warp count compare against the model

M038 names ``random_mixed`` because the reconvergence testbench runs each of
its programs to its cycle limit with this fault and takes longer than the
wall-clock limit. ``stack_read_return`` asserts that a stack read returns to
its warp exactly three cycles after its grant.

.. csv-table:: Rows resolved without a killing test
   :header-rows: 1

   Row, Fault, Resolution
   M026, ``>`` made ``>=`` in the elaboration-time search for the largest unit credit limit, proved equivalent by eqy on build R
   M028, "the fetch-group logic elaborated on build R, which has one group", proved equivalent by eqy on build R. Build C has four groups and elaborates the same logic either way.
   M046, the payload register of ``gzws_rr_pick`` set to ones at reset, "waived, because the payload is read only with its valid, which stays low from reset to the first grant, so the reset value is never seen"

The proof of M028 first runs ``opt -full`` and ``opt_dff -sat`` on both
designs, because with one group the mutant's active-group register is never
loaded and only then becomes the constant that the original ties off.

Equivalence
-----------

``make equiv`` proves with eqy, outside CI, that the whole ``gzws_top`` of the
current RTL is equivalent to the ``gzws_top`` of the reference commit
``EQUIV_REF`` (2b476a3 by default). ``BUILD`` (``r`` or ``c``) selects the
build and ``EQUIV_SIZE`` the sizes (``layout`` or ``full``). The target keeps
its files in ``build/equiv/BUILD-SIZE`` and prints the wall and processor time
of the run and the result. The current RTL cannot be equivalent to the
release layouts of commits 2b476a3 and b21c14f, because the credit check of
fetched instructions changed what the block does, and the table below is of
release 3.0.

The ``rtl`` and ``syn`` folders of the reference are exported with
``git archive`` and read with the defines of its own ``syn/gzws_layout.f``
(at the layout sizes) and of its build's file list (``rtl/gzws_r.f`` or
``rtl/gzws_c.f``), so the reference must be a commit whose sizes are still set
by these defines, such as 2b476a3 or b21c14f. slang keeps the first definition
of a macro, so the layout sizes are placed ahead of the build's own defines.
The current RTL is read with its file list, and every size, the variant and
the wait limits are given as parameters of ``gzws_top``, the
``VERILOG_TOP_PARAMS`` that ``syn/config.mk`` passes to the layout flow.

Both sides are read by ``read_slang`` with the hierarchy kept, as the layout
flow reads them, and are then flattened. The RAM model ``gzws_ram_1rw`` is a
black box on both sides. Every instance (the register banks and the stack RAM)
is emptied and removed by ``expose -evert``, which turns its inputs (clock,
enable, write, address and write data) into outputs of the top that are
compared, and its read data into an input that both sides share. Arrays that
``read_slang`` infers as memories are mapped to flops. eqy matches nets by name
and proves one partition per net, first with the SAT solver of Yosys (temporal
induction of at most 5 steps, 20 s) and then with ``abc pdr``. The target
fails when eqy does not end with PASS, when any partition is not proved, when
a port of one top is missing from the other, and when a named net of either
design has no net of the same name in the other.

.. csv-table:: Runs that tie each release to its layouts, at the layout sizes
   :header-rows: 1

   Build, RTL against reference, Run by, Result, Partitions, Wall time, Processor time, Peak memory
   R, b21c14f against 2b476a3 (release 2.0), ``make equiv``, equivalent, 1294, 256 s, 383 s, 1.4 GB
   R, ff3d404 against 2b476a3 (release 3.0), ``make equiv EQUIV_JOBS=2``, equivalent, 1294, 145 s, 271 s, 1.39 GB
   C, ff3d404 against b21c14f (release 3.0), ``make equiv BUILD=c EQUIV_REF=b21c14f EQUIV_JOBS=2``, equivalent, 1329, 152 s, 279 s, 1.35 GB
   C, "ff3d404 against b21c14f, read as its layout flow read it (release 3.0)", the steps of the target with the reference read as below, "equivalent, no net unmatched", 1329, 163 s, 300 s (as eqy reports it), 1.35 GB

Every partition of these runs was proved by the SAT step. The peak memory is
the largest sum of the resident memory of a run's processes, sampled every 2 s
outside the target, on an 8-core machine shared with other runs.

The layout flow of commit b21c14f, where build C was laid out, read build C's
own defines ahead of the layout sizes, unlike the target. slang then gave that
commit's package 8 collectors, so its top holds an operand read list of 24
entries where the units drive and read 6. The last run in the table reads the
reference in that order, with the flow's parameters of ``gzws_top``, through
the same eqy file and unmatched-net check as the target, and shows that the
top of commit ff3d404 is equivalent to the laid-out top of build C as well. Build R has
no size define of its own at commit 2b476a3, so the target reads it as its
flow did.

The full-size check (``EQUIV_SIZE=full``) has not been completed. Each design
holds about 259,000 cells after the arrays are mapped to flops. On an earlier
RTL of the same logic, runs of ``make equiv EQUIV_SIZE=full`` for build R
were stopped when their memory passed 4 GB, the last with 1932 of 2246
partitions proved and none failed, about 20 s after the SAT step had started
on the pending-write counts of the scoreboard.
The partition of ``u_scoreboard.count_q`` alone, run by hand with ``abc pdr``,
passed in 678 s with 0.6 GB. Build C at full size has not been run.

Two faults applied to copies of the tree make the check fail on build R at
the layout sizes: row M030 of the mutant table fails the partition of
``u_scoreboard.count_d``, and the lowest bit of the bank address inverted at
the RAM port of ``gzws_regfile`` fails the address partitions of all four
banks. The check does not cover the RAM model and the synthesis RAM wrapper,
bits that the reference leaves undefined, configurations other than those in
the table, or the synthesized and laid-out netlists.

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
