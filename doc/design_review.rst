Design review
=============

The plan was reviewed twice before design by reviewers who had only the
requirements and the plan, and once more when the operand path was changed to
forward read data and to hold writes in slots per bank (DR20 to DR24). A fault
of the plan found later by a proof is kept in the same table (DR25). Two later
changes were reviewed the same way, each by one reviewer: the scheduler's
two-level pick (DR26 to DR31) and the held fetch credits with lane-by-lane
launch writes (DR32 to DR36). The load-store unit's plan was reviewed the
same way (DR40 to DR44), and its protocol models added DR45 and DR46. The
credit check of fetched instructions was reviewed by one reviewer against the
interface specification and the microarchitecture (DR47 to DR52). The
tables keep every fault they could show, with the fix taken and the test or
run that covers it. Test names are kernels in
``dv/tests/cases`` (run by ``make test``), testbench tests in
``dv/tests/tests.list``, unit testbenches in ``dv/units`` and checker
assertions in ``dv/checkers``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR1
     - Eligibility is registered, so picks by different warps in consecutive
       cycles see the same credits and queue space. Three full-mask ALU picks
       reserve 12 of 8 credits and a third instruction is written into a full
       two-entry queue and lost, which hangs its warp.
     - serious
     - The scheduler holds the unit credit counters and the former-queue
       occupancy, checks them live in the pick cycle and charges them in the
       same cycle. The queue has four entries.
     - ``credit_exhaust``; scheduler checker (credits within limits, queue
       never above its depth)
   * - DR2
     - Eight credits against a credit loop of about k + 8 + L cycles cap
       full-mask issue at 0.67, and at ROWS = 16 a full warp never issues.
     - serious
     - Credits are 32 for the ALU, MUL and SFU and 128 for the LSU, and an
       elaboration check requires each to be at least ROWS.
     - ``perf_issue_full``, ``perf_issue_row``; elaboration check in
       ``gzws_scheduler``; the ROWS = 16 builds of ``make sweep``
       (``sixteen_rows``, both variants)
   * - DR3
     - A loop's back-edge branch is still out when its fall-through reaches
       the buffer head. Popping then loses the threads that left the loop in
       earlier iterations.
     - serious
     - A pop starts only for a warp with no branch, pop or redirect pending.
     - ``loop_divergent_exit``, ``sm3_hash``; reconvergence testbench
   * - DR4
     - A store waits on a bank while a later load of the same warp completes
       first and is dispatched first, so it reads stale memory.
     - serious
     - Only the oldest undispatched LSU sub-warp of each warp may be
       dispatched.
     - ``store_load_conflict``; dispatch checker (LSU order per warp)
   * - DR5
     - A warp reaches BAR with a store still in a collector, the barrier
       opens and another warp loads stale data.
     - serious
     - A warp counts as arrived only after it has drained.
     - ``barrier_half_exited``; reconvergence testbench
   * - DR6
     - With fetch groups of one or two warps and the two-cycle rule, the
       active group issues at most every third cycle and never switches, so
       a ready warp in another group waits without bound.
     - serious
     - The active group sets priority only, and the pick falls to other
       groups when it has no request. A warp that has waited
       ``GROUP_WAIT_LIMIT`` cycles outside the group is served in place in the
       priority set (DR30, DR31 and the third round below).
     - ``make perf-groups`` (issue rate at group sizes 1, 2, 4 and 16);
       ``perf_group_move``; ``sched_group_fallback`` on build C and at fetch
       groups of one; ``sched_overdue_in_place`` and ``sched_overdue_sfu``
       (an overdue warp served in place without a group move, also when short
       of SFU credits); the wait-bound proof (``gzws_scheduler_wait.sby``).
   * - DR7
     - Records of a destination-less ALU instruction look like branch
       outcomes and resolve a pending branch on the wrong threads.
     - serious
     - The tag carries a branch bit and only branch records are merged.
     - ``nodest_before_branch``
   * - DR8
     - A trapped or exited warp's buffer and an in-flight instruction survive
       into the next launch of its slot.
     - serious
     - A trap sends STOP and flushes, STOP drops unpresented credits and later
       instructions until START, and a launch clears every per-warp flag.
     - ``relaunch``, ``exit_in_flight``; reconvergence testbench
   * - DR9
     - Two workgroups of three warps launched interleaved on four slots reach
       BAR with two of three arrived each and no slot ever frees.
     - serious
     - The first header of a workgroup reserves slots for the whole
       workgroup, and bad sizes are protocol errors.
     - ``launch_interleave``, ``err_bad_header``
   * - DR10
     - A duplicated record is accepted while its warp has other sub-warps
       outstanding, so counts drop early.
     - minor
     - Not detected, because it is a unit-model protocol violation. The
       specification states it.
     - none
   * - DR11
     - With ROWS = 1 a row field declared as [clog2(ROWS)-1:0] is two bits
       wide and shifts record layouts.
     - minor
     - Row fields are at least one bit wide and tied to zero.
     - lint and tests of the ROWS = 1 builds in ``make sweep`` (``one_row``,
       both variants)
   * - DR12
     - A ready that is low in reset yet accepts a launch in the first cycle
       after reset needs a combinational gate with rst_n.
     - minor
     - Ready comes from a flop reset to zero and rises at the first edge after
       reset, so a first-cycle access waits one cycle.
     - ``reset_first_cycle``
   * - DR13
     - The issue-rate budget left out bank conflicts, which raise collector
       occupancy to about 3.8 cycles.
     - minor
     - Budget corrected.
     - ``perf_issue_full``, ``perf_issue_row``; operand-path testbench
   * - DR14
     - With two banks per lane a two-source stream needs three accesses on
       two single-port banks, so 0.9 is out of reach.
     - minor
     - Targets are measured on the shipped builds and the sweep reports the
       two-bank figure.
     - ``make sweep`` (``two_banks``, build R): 0.656 at full masks and 0.629
       at one-row masks
   * - DR15
     - A popped entry below the base could match a stale rpc, because the
       stack word had no value for "no rpc".
     - minor
     - The all-ones PC means no rpc.
     - ``base_reconverge``; reconvergence testbench
   * - DR16
     - Workgroup A has five of ten warps launched when B's first header
       arrives and waits for slots. A's remaining headers are queued behind
       B's on the port and A's warps wait at BAR, so neither moves.
     - serious
     - Headers of one workgroup must be consecutive. A header of another
       workgroup while one is partly launched is dropped with its register
       beats and sets LAUNCH_INTERLEAVED.
     - ``err_interleaved``, ``launch_interleave``
   * - DR17
     - In variant C a record writes a different bank in each lane and must win
       all of them in one cycle, so one urgent read in any lane refuses the
       whole record and packed sub-warps settle near 0.7 per cycle.
     - serious
     - Writes are held in write slots per lane and bank in variant C, so a
       record is taken when each bank it needs has a free slot and its lanes
       are written as their banks allow. The scoreboard count is released when
       the record retires after its last lane.
     - ``perf_issue_scattered`` and ``perf_issue_row`` on build C; write-slot
       checker
   * - DR18
     - Fifteen one-row warps keep taking single SFU credits as they return,
       so a full warp that needs four at once never issues.
     - serious
     - After CREDIT_WAIT_LIMIT cycles refused for credits, the unit is
       reserved for the oldest such warp until it issues.
     - ``credit_exhaust`` and the performance and random kernels reach the
       reservation (cover points ``c_reserve_holds_other`` and
       ``c_reserve_served``); scheduler checkers (a reserved unit is picked
       only by its waiter, a reservation only after ``CREDIT_WAIT_LIMIT``
       refused cycles). ``sfu_starvation`` runs a full warp short of SFU
       credits behind one-row warps, and fails with the reservation removed
       (a deliberate test bug run by hand, recorded in the verification
       document)
   * - DR19
     - Freeing a collector only in the cycle after dispatch leaves about 14 %
       of cycles with no collector ready, about 0.86 sub-warps per cycle with
       four collectors.
     - serious
     - A collector taken by dispatch is allocated again in the same cycle.
       The take decision uses registered dispatch-queue state only.
     - ``perf_issue_full``, ``perf_issue_row``; operand-path testbench
   * - DR20
     - Build C, ``add r8`` on threads 0, 1 and 16 (two sub-warps). The first
       sub-warp's lane 1 write loses its bank to an urgent read and lands in
       the cycle of the second sub-warp's write, so both records complete
       together, one decrement per cycle leaves the count of r8 at one and
       the warp hangs. Credits and outstanding counts break the same way.
     - serious
     - Completed records retire in the order they were taken on their port,
       one per port per cycle, and only retirement releases the scoreboard
       count, returns the credit and decrements the outstanding count.
     - ``same_cycle_writes`` on build C; writeback checker (retirement order,
       no counter underflow, cover point ``c_retire_same_cycle_completions``)
   * - DR21
     - Build R, one-row two-source stream. The ALU port's head record loses
       its bank to an urgent read in about one cycle in ten and that write
       cycle is lost for good, which caps the issue rate near 0.90.
     - serious
     - Writes are held in slots per bank (per lane and bank in variant C) and
       each bank drains its own slots.
     - ``perf_issue_full``, ``perf_issue_row`` and ``perf_issue_scattered`` on
       both builds, with their margin over 0.9, and the same streams on ten
       seeds each on build R, build C and build C at four collectors
       (``make perf-seeds``)
   * - DR22
     - Build C, a repeated last record. The outstanding count stays at one
       until the first copy's last lane is written, so the copy passes the
       idle-warp check and later wraps the counts, and the warp never
       completes.
     - serious
     - A per-warp count of records not yet taken, decremented when a record
       is taken, drives the idle-warp check.
     - ``duplicate_last_record`` on build C; scoreboard checker (no
       underflow)
   * - DR23
     - The old sub-warp's last word returns into a collector that dispatch
       takes and the former refills in the same cycle. If the returning word
       marks its operand arrived, the new sub-warp later dispatches with the
       old operand.
     - serious
     - The allocation wins: the new sub-warp's arrived bits and fields are
       written, and the returning word leaves with the old sub-warp only.
     - operand-path testbench (refill on the cycle of a last-word return, both
       builds); collector checker (``a_refill_arrived_from_alloc``, cover point
       ``c_refill_on_last_return``)
   * - DR24
     - The meeting table still said that launch writes go last, against the
       new launch wait limit.
     - minor
     - The table gives the launch wait rule: a launch write takes only banks
       that no unit record wants until it has waited ``LAUNCH_WAIT_LIMIT``
       cycles, then goes ahead of unit records but not of urgent reads.
     - ``relaunch_traffic`` on build C; write-slot checker (launch wait bound, cover
       point ``c_launch_write_overdue``)
   * - DR25
     - With the former queue full, the round-robin winner keeps its turn only
       while the set of requesting warps stays the same. A warp that reserves
       a unit joins the priority set and takes the turn, a warp that reserves
       the winner's own unit drops the winner's request, and a winner that
       needs one credit is never short long enough to reserve the unit
       itself. From reset, with every head at the ALU, a ready warp waited
       42 cycles, past the stated bound.
     - serious
     - The winner held back by the full queue is held and picked first once
       it requests again. A warp shut out by another warp's reservation
       counts as refused, so the warps waiting on a unit take its reservation
       in the order they started to starve.
     - scheduler wait checker in every top-level test; the wait-bound proof
       (``gzws_scheduler_wait.sby``), which passes since the pick was changed
       as in the third round below.

Review of the scheduler change
------------------------------

The wait-bound proof showed that an overdue warp which moved its whole fetch
group, and an overdue member which held the group in place, let a ready warp
wait past any stated bound. The pick was changed to serve overdue warps in
place, in a priority set of the active group's members, the reservation
holders and the overdue warps. One reviewer with the requirements and the
changed plan found the faults below, and the plan took the fixes before the
RTL was changed. The rows keep the reviewer's numbering, which continues after
DR25.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR26
     - Charging a former-queue entry on every pick lets four warps that pick
       EXIT fill the count with an empty queue, so the former never pops and
       every other warp hangs. Exempting CTRL from the check alone lets warps
       looping on NOP and JMP move the pointer past a waiting ALU warp for
       ever.
     - serious
     - CTRL takes no entry and no credit. The queue is checked for the
       round-robin winner only, and a winner turned back by a full queue holds
       its turn with no other pick in that cycle.
     - ``sched_ctrl_full_queue`` on both builds, with the wait checker on;
       assertion ``a_charge_matches_queue`` (charged entries equal the queue's
       contents) in every top-level test
   * - DR27
     - The stated wait bound put the credit phase before the pointer phase. A
       warp that needs four credits can lose them during its turn to a
       one-credit warp picked just before it, older reservations each last
       until their holder is picked, and gathering *k* credits takes up to
       ROWS returns, so the true bound is quadratic in NUM_WARPS and grows with
       ROWS.
     - serious
     - The bound is derived phase by phase with ROWS and the two environment
       bounds (a credit returned within B cycles, a full queue popped within Q
       cycles), and stated in the interface specification.
     - ``gzws_scheduler_wait.sby`` (unbounded, k-induction with the scheduler
       invariants and a pick-round lemma); the same bound as
       ``a_wait_bound`` in every top-level test
   * - DR28
     - Type parameters passed down to the units are rejected by the older
       built-in SystemVerilog reader of Yosys.
     - serious
     - The flow reads the design through read_slang only, which takes the
       size parameters of ``gzws_top`` and the type parameter of
       ``gzws_fifo``.
     - ``make elab`` and ``make synth`` read the design through read_slang
   * - DR29
     - A reservation holder takes every returning credit while one-credit
       warps of the same unit are refused, so the issue slot idles, contrary
       to a slot that never idles while a warp is eligible.
     - minor
     - The guarantee is restated: the slot never idles while a request exists
       that no reservation blocks.
     - the issue-loss probe (``gzws_top_issue_loss_checker``), which charges
       reservation stalls as a cause of their own
   * - DR30
     - With one shared pointer and fetch groups of one warp, every priority
       pick returns the pointer to just after the active warp, so the picks
       outside the group serve only the next two warps and the rest wait
       ``GROUP_WAIT_LIMIT`` cycles every time.
     - minor
     - Each level has its own pointer, which moves only on a pick at its
       level.
     - ``sched_group_fallback`` on build C and at fetch groups of one (every
       outside warp picked within 32 cycles)
   * - DR31
     - A trapped warp draining 300-cycle loads is live, but neither exited,
       at a barrier nor blocked on a long-latency result, so its group cannot
       move for the whole drain.
     - minor
     - A stopped or trapped warp that is draining counts as exited for the
       group rule.
     - ``sched_trap_drain`` on build C (group moves off a group whose other
       member is stopped)

Review of the fetch-credit change
---------------------------------

The issue-loss probe showed that the single fetch port lost about two fetches
per loop iteration to instructions fetched past a taken branch, which capped
one-row issue near 0.94, and that launch beats on build C waited for all
lanes to have an empty write queue on their bank at once. The plan was changed
to hold the fetch credit of a popped entry while control flow of its warp is
unresolved, and to write launch beats lane by lane. One reviewer with the
requirements and the changed design found the faults below in the held-credit
rule and none in the launch rule. The fixes were made before the change was
merged.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR32
     - Held credits went back only in cycles in which no pop returned a
       credit. With one-row warps popping in every cycle, a warp whose two
       credits were held after a uniform not-taken branch never got a free
       cycle, its buffer stayed empty and it was never picked.
     - serious
     - A held credit whose release is allowed takes the credit port ahead of
       a pop's credit, round-robin among such warps, and that pop's credit
       joins its own warp's held count. Both credits of a warp are back within
       2 x ``NUM_WARPS`` cycles of its release being allowed.
     - ``held_credit_return`` on both builds; assertions
       ``a_release_within_turn`` and ``a_release_every_owed_cycle``
   * - DR33
     - The plan said held credits go back once the warp is ready again, so a
       credit could go back with a JMP still in the buffer and fetch an
       instruction that the JMP then flushes.
     - minor
     - A held credit goes back only while the hold condition is false: no
       branch, JMP or EXIT in the buffer and nothing popped and unresolved.
       The RTL already did so, and both documents now say it.
     - assertion ``a_release_after_flow``; ``branch_conditions``,
       ``if_else``, ``uniform_in_divergent``, ``loop_divergent_exit``
   * - DR34
     - A branch still in flight, or written in the cycle of a pop, is not
       seen, so the pop's credit goes out and one fetch per taken branch is
       still flushed.
     - minor
     - Not fixed. The budget is restated as control flow already in the
       buffer, which caps a 30-instruction loop at 30/31 rather than 30/32
       without held credits.
     - none (reasoning only; no test counts flushes per branch)
   * - DR35
     - Holding credits at BAR costs time and saves nothing, because a barrier
       release sends no command and nothing fetched past BAR is flushed.
     - minor
     - BAR and NOP hold no credit.
     - ``barrier_half_exited`` on both builds
   * - DR36
     - The plan named scheduler eligibility as the release condition, which
       needs a valid head and would deadlock a warp with an empty buffer, and
       left open whether a held return and a clearing command can meet.
     - minor
     - The documents name the reconvergence unit's ready flag. A command
       clears the held count in the cycle it is requested and blocks any
       release of that warp, so no credit of the old stream is presented
       after it.
     - assertion ``a_credits_bounded`` (credits of a warp never exceed two)

Review of the load-store unit plan
----------------------------------

The load-store unit's plan was reviewed before its design by one reviewer who
had the requirements, the plan and the issue stage's dispatch, writeback,
ordering and barrier rules (DR40 to DR44). The protocol models then found a
fault in the fill timing that the plan left open (DR45) and a reading of the
no-install rule that loses a store (DR46). Test names are tests of
``dv/tests/lsu_tests.list`` (``make test`` reports them as ``lsu-NAME``) and
assertions and cover points of the bound checkers ``dv/checkers/gzws_lsu_*``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR40
     - A load hit, a store miss and an illegal opcode accepted in cycles 0, 2
       and 3 complete in one cycle, from S, T and C. A completion queue with
       one write port drops one of them, and its record never returns.
     - serious
     - Each slot has a complete bit, set from S, T and C in the same cycle,
       and R picks among them round-robin.
     - ``back_to_back``; cover points ``c_load_and_store`` and
       ``c_three_completions``; assertion ``a_round_robin_bound``
   * - DR41
     - With every register from A to T full, a ready computed from T's
       outcome runs through the set select, the tag compares and the merge
       count to about 1,500 hold enables and out of the block, past 2.5 ns.
       A ready registered behind one input register halves the rate.
     - serious
     - ``dispatch_ready`` is a flop of the input buffer and the free-slot
       count, a two-entry buffer sits before T with a registered ready, and
       the target count and no-install bit are copied into the way state.
     - ``perf_hit_rate`` (0.95 sub-warps per cycle or more); ``make synth
       BUILDS=lsu`` timing; assertions ``a_ready_rule`` and
       ``a_ready_registered``
   * - DR42
     - An MSHR with two targets still serves its second target after its
       way is VALID, so "each busy MSHR owns one PENDING way" is false.
     - minor
     - MSHRs are WAITING and then SERVING, and the invariants are stated over
       WAITING MSHRs.
     - assertions of ``gzws_lsu_mshr_checker`` and
       ``gzws_lsu_tags_checker`` (ownership, reads outstanding); the formal
       proofs are not written yet
   * - DR43
     - At 256 sets of 8 ways the flop tags are about 51,000 flops behind a
       256:1 select, which cannot be a one-cycle T.
     - minor
     - ``L1_SETS`` at most 128 and ``L1_SETS`` x ``L1_WAYS`` at most 512.
     - range check of ``gzws_lsu`` at elaboration; the sweep of the LSU's
       ranges and synthesis at the largest point have not been run
   * - DR44
     - Every thread loads a line and stores another word of it. The load
       makes the line PENDING, and a store that stalls on it holds T for the
       whole memory latency, so every other warp waits.
     - serious
     - A store to a PENDING line queues its write and marks the MSHR
       no-install. The fill serves the older merged loads and leaves the way
       INVALID. Only a load of that line behind the store waits for the fill.
     - ``model_sixteen_warps_pending_line`` (store records return while the
       read is held, no stall counted); ``model_load_behind_store``;
       ``barrier_order``; the Murphi models
   * - DR45
     - The fill register is loaded at the end of the cycle that takes a read
       response. A hit in T in that cycle reads the fill as idle and goes to
       D in the next cycle, where an install in the first cycle after the
       response also uses D.
     - serious
     - The install uses D two cycles after the response. In the cycle
       between, the fill holds D and T sends no access that needs it.
     - ``model_install_meets_hit`` (release swept over 11 cycles); assertion
       that the fill and T never drive D in one cycle
   * - DR46
     - A store reaches T after the response is taken and before the install.
       If the fill took the no-install bit when it took the response, the
       install sets the way VALID with data older than the store.
     - serious
     - The install reads the MSHR's no-install bit in the install cycle. A
       store that meets the install cycle itself waits one cycle.
     - ``model_store_before_install``, ``model_store_in_install`` (release
       swept over 21 cycles); assertion that a no-install fill never leaves
       its way VALID
   * - DR47
     - The check accepts an instruction while the warp's valid entries and
       held credits are fewer than two, so an instruction presented in the
       cycle in which its credit is on ``fetch_credit_valid`` is taken. The
       specification did not say whether a credit can be spent in that
       cycle, so a fetch model written from it could be judged either way.
     - minor
     - The specification states that a presented credit can be spent in
       the same cycle, and the microarchitecture why the counts allow it.
     - ``fetch_credit_same_cycle``; kernel ``random_same_cycle``;
       ``err_pop_credit`` (one to six cycles before the credit); assertion
       ``a_write_with_credit``
   * - DR48
     - The held count is cleared in the cycle the command is requested. A
       command that waits for the command port would leave cycles in which an
       instruction without a credit is taken before the flush.
     - none
     - No fault. The count is cleared and the entries flushed in the cycle
       the reconvergence unit hands the command to the buffer, which is
       always one cycle before it is presented, and a command that waits
       inside the reconvergence unit clears nothing. The microarchitecture
       now says so.
     - ``fetch_before_command``; assertions ``a_flush_empties`` and
       ``a_credits_bounded``
   * - DR49
     - The errors table gave ``FETCH_NO_ENTRY`` as an instruction with both
       entries full, so a reference model written from it would take an
       instruction sent without a credit while one entry is free behind a
       held credit.
     - minor
     - The errors table and the ``ERROR`` register give it as an instruction
       for a running warp without a credit, as the fetch interface does.
     - ``err_held_credit``, ``err_no_entry_held``
   * - DR50
     - No error rule was given for an instruction of a warp presented in the
       cycle of its command, and the block drops one in the cycle before as
       well.
     - minor
     - The specification states that instructions presented in the cycle of
       the command or in the cycle before are dropped without an error,
       whatever credits the fetch model held.
     - ``fetch_before_command``
   * - DR51
     - The microarchitecture said that STOP gives the fetch model two new
       credits, while the specification gives them for START and REDIRECT
       only.
     - minor
     - START and REDIRECT give two credits, and STOP leaves none until the
       next START.
     - ``relaunch``, ``relaunch_traffic``
   * - DR52
     - A branch that arrives in the cycle of a pop whose credit is deferred
       behind a returned held credit does hold that credit, which the
       microarchitecture said never happens.
     - minor
     - Performance only, no instruction is lost. The microarchitecture names
       the exception.
     - the issue-rate kernels (``perf_issue_full``, ``perf_issue_row``,
       ``perf_issue_scattered``), whose rates include it
