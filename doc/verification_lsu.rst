Load-store unit verification
============================

The load-store unit is verified at its ports by ``tb_gzws_lsu``
(``dv/tb/tb_gzws_lsu.sv``), which drives ``gzws_lsu`` with sub-warps, answers its
memory requests from a memory model and checks every record against a reference
model of the memory rules of :doc:`interface` (chapter "Load-store unit"). The
testbench, the memory model and the reference model are written from that
chapter, the register chapter of the unit and the port list of ``gzws_lsu``.
The bound checkers of the unit's modules run in every test.

Memory model
------------

``gzws_lsu_mem_model`` (``dv/tb/gzws_lsu_mem_model.sv``) takes the parameter list
of ``gzws_lsu`` and connects to its memory ports. The cluster testbench uses the
same module. It holds a word-addressed memory in which a word never written
reads as zero.

A request is performed when it is accepted. A read takes the line as it is then
and a write changes memory at once, so requests to one line take effect in
acceptance order and a read sees every write accepted before it. Each response
gets its own latency, and a due response is picked at random among those due, so
responses return in any order across requests. A response is never held back
until a later request. Write acknowledges and the read data of an error
response carry random values in the fields that the unit must ignore.

A testbench sets the knobs below by hierarchical reference, before or during a
run.

.. list-table::
   :header-rows: 1

   * - Knob
     - Default
     - Meaning
   * - ``latency_min``, ``latency_max``
     - 100, 300
     - cycles from acceptance to the response, uniform
   * - ``short_percent``
     - 10
     - share of responses with a latency of 1 to 8 cycles instead
   * - ``request_ready_percent``
     - 100
     - chance that ``mem_request_ready`` is high in a cycle
   * - ``read_error_percent``, ``write_error_percent``
     - 0
     - share of responses with ``error`` set
   * - ``reorder``
     - 1
     - 0 returns responses in acceptance order
   * - ``seed``
     - 1
     - seed of the model's own random stream

.. list-table::
   :header-rows: 1

   * - Function
     - Action
   * - ``load_word(byte_address, value)``
     - sets a word, before a run or behind the unit
   * - ``peek_word(byte_address)``
     - returns the current word
   * - ``clear()``
     - empties the memory and the read counts
   * - ``reads_of_line(line)``, ``clear_line_reads()``
     - line reads accepted per line, for the merging target
   * - ``written_words(addresses)``
     - the word addresses that hold a value, for the end-of-test comparison
   * - ``reads_outstanding()``, ``idle()``
     - reads not yet answered, and whether any response is still owed
   * - ``inject_stray_read(mshr)``
     - presents a read response whose ``mshr`` names no outstanding read, the
       first such index from ``mshr`` on when it is given, else from a random one
   * - ``inject_stray_acknowledge()``
     - presents a write acknowledge once no write is outstanding
   * - ``take_read_error(line, cycle)``
     - returns the lines answered with a read error, oldest first

The model also keeps counts for the testbench: ``reads_total``,
``writes_total``, ``read_errors_total``, ``write_errors_total``,
``injected_total``, ``writes_outstanding_max`` and ``violations``.

While an injected response waits, ``mem_request_ready`` is held low, so no
request can make it a legal answer. A stray read requested while ``rst_n`` is
low is presented from reset on, so it meets the first cycle after reset.

The model checks the rules of the unit that it can see and counts each
violation. A violation fails the run at its end in every testbench that holds
the model.

* ``mem_request_valid`` is low in reset, and a request is held unchanged until
  it is taken.
* A write has ``mshr`` zero and at least one word in ``word_mask``.
* A read has ``word_mask`` and ``data`` zero.
* A read never names an ``mshr`` whose read is outstanding, and never reads a
  line whose read is outstanding.
* At most 255 writes are outstanding.

Write acknowledges with ``error`` set are still performed. The specification
gives no outcome for the data of a failed write, so the model keeps memory and
the shadow memory equal.

Reference model
---------------

The reference model (``dv/model/gzws_lsu_ref_model.sv``, package
``gzws_lsu_ref_model``) keeps a shadow memory and the list of sub-warps in
flight. A sub-warp takes effect in the cycle in which ``dispatch`` accepts it,
as the memory order of :doc:`interface` states. A load lane takes the word of
the shadow memory at that point, and a store replaces the words its lanes
write. When several lanes of one store write one word, the word holds each of
their values as a candidate, and the first record or memory check that reads it
settles the value, so every later read must agree.

A load lane may also return zero when the memory answered a read of its line
with an error while the load was in flight.

A record is matched to the oldest sub-warp in flight with the same ``tag``,
``lane_valid`` and ``lane_row`` whose expected record it equals. It must have
``taken`` zero, the ``write`` bit of its opcode, zero data in every invalid lane
and in every lane of a store or an illegal opcode, and an allowed value in each
valid load lane. A record that matches no sub-warp in flight is reported as
duplicated or invented, and a sub-warp still in flight at the end as lost.

The model also counts LW and SW sub-warps and line accesses, where a sub-warp
makes one access per distinct line of its valid lanes.

Work in flight at a reset is lost, and a store accepted since the memory was
last known to hold every store may or may not have reached it. After a reset the
testbench compares every word of memory with the values that word has held
since that point, and the shadow memory takes the memory's contents.

Testbench
---------

The dispatch driver presents queued sub-warps with random gap cycles, and
``writeback_ready`` is high in a random share of cycles. Inputs change one time
unit after the rising edge and outputs are sampled at the falling edge. An
instruction of a warp is split into sub-warps as build R forms them (one row
each, lane *l* of row *r* is thread *r* x ``NUM_LANES`` + *l*) or as build C
forms them (the *j*-th active thread of each lane column). Operands of invalid
lanes are zero, as the issue stage sends them.

Every test checks these rules in every cycle:

* the ready and valid outputs are low in reset and before the first rising
  edge after it,
* every APB transfer completes with one wait state, and a write returns zero
  data,
* a record is held unchanged until it is taken,
* no more than ``NUM_SLOTS`` sub-warps are in flight,
* every record matches the reference model.

Every test ends with the same checks. The unit must return every record, set
``STATUS.DRAINED`` with ``BUSY`` and ``INVALIDATING`` clear, and owe the memory
model nothing. Memory must equal the shadow memory. ``LOADS``, ``STORES`` and
``ACCESSES`` must equal the model's counts, ``MISSES`` must equal the line reads
that the memory took, and ``HITS`` + ``MERGES`` + ``MISSES`` must lie between
the load accesses and all accesses. ``ERROR`` must hold exactly the bits of the
events the test caused (an illegal opcode, an error response, an injected
response), and ``irq`` must equal the OR of ``ERROR`` and ``IRQ_ENABLE``. Each
test has a watchdog of 400,000 cycles.

The random tests address four sets of the cache with twice as many lines per
set as there are ways, so they make hits, misses, merges, evictions and stores
to lines with reads outstanding. Masks are full, one row, one thread or random,
addresses are unit-stride, broadcast, random over the region or random in one
line, and the low two address bits are random. The memory latency is 1 to 300
cycles with 30 % short ones.

Tests
-----

Tests are listed in ``dv/tests/lsu_tests.list`` with a seed and a build. Build
``r`` is the unit at its default sizes, and build ``small`` has 16 sets, 2 ways,
4 MSHRs, 2 targets, 8 slots and a request queue of 2.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``random_r``, ``random_c``
     - random loads and stores of 16 warps in build R or C shapes, with memory
       and writeback backpressure (70 % ready)
   * - ``random_errors``
     - as above, with 3 % illegal opcodes and 3 % read and write errors
   * - ``random_backpressure``
     - as above, with both memory ports and writeback ready in 25 % of cycles
   * - ``one_lane``
     - one active lane, load miss and hit, store and load of the stored word
   * - ``sixteen_lines``
     - a sub-warp whose sixteen lanes fall in sixteen lines, loaded, stored and
       loaded again, with the ``ACCESSES`` count
   * - ``one_word``
     - every lane on one word (with different low address bits), loads and a
       store whose lanes collide
   * - ``variant_c_rows``
     - build C sub-warps with mixed rows from sparse masks
   * - ``mshrs_full``
     - four more misses than MSHRs, with ``NUM_MSHRS`` reads outstanding and
       ``STALL_MSHRS`` counted
   * - ``targets_full``
     - three more loads than ``MSHR_TARGETS`` on one outstanding read, with
       ``MERGES`` and ``STALL_TARGETS``
   * - ``ways_pending``
     - two more misses than ways in one set, with no more reads outstanding than
       ways and ``STALL_WAYS`` counted
   * - ``slots_full``
     - writeback held low until exactly ``NUM_SLOTS`` sub-warps are accepted,
       with ``STATUS.BUSY`` set and ``DRAINED`` clear
   * - ``queue_full``
     - stores with ``mem_request_ready`` low, with ``STALL_QUEUE`` counted and
       no write taken
   * - ``writes_outstanding``
     - 295 one-line stores against a memory latency of 1200 cycles, with exactly
       255 writes outstanding at most
   * - ``back_to_back``
     - a load hit, a store miss and an illegal opcode taken in three consecutive
       cycles by an idle, warmed unit, each record returned exactly once
   * - ``barrier_order``
     - a full-line load and a one-word store on one line by each of 16 warps,
       then each warp loads its stored word, then after every record has
       returned another warp loads the line
   * - ``invalidate_misses``
     - a held line changed behind the unit, then ``CONTROL.INVALIDATE`` with
       misses outstanding: ``dispatch_ready`` low within two cycles,
       ``INVALIDATING`` set, the next sub-warp taken only after every earlier
       record and read, and the held line read again with its new value
   * - ``err_read``
     - a read error: zero data, ``ERROR.READ``, the error record with the line
       address, ``irq``, the line read again, ``OVERFLOW`` on a second error,
       ``IRQ_ENABLE`` and write-one-to-clear
   * - ``err_write``
     - a write acknowledge with an error: ``ERROR.WRITE``, the error record,
       ``irq``
   * - ``err_stray_read``
     - a read response for an identifier with no read outstanding, on an idle
       unit and with misses outstanding: ``ERROR.PROTOCOL`` and the error record
   * - ``err_stray_read_queued``
     - with ``mem_request_ready`` held low and four load misses queued, a read
       response naming each MSHR in turn, those of the queued reads among them:
       ``ERROR.PROTOCOL`` for every one, then the loads return the memory's data
   * - ``err_stray_acknowledge``
     - an acknowledge with no write outstanding: ``ERROR.PROTOCOL``, and a later
       write completes
   * - ``err_opcode``
     - opcodes other than LW and SW: zero data, ``write`` equal to
       ``dst_valid``, no memory access, ``ERROR.OPCODE`` and ``OVERFLOW``
   * - ``reset_alone``
     - traffic, drain, then reset of an idle unit: register reset values, then
       traffic
   * - ``reset_traffic``
     - three resets at random points of random traffic with errors, then
       traffic
   * - ``reset_first_cycle``
     - a sub-warp, an APB read of ``ID`` and a stray read response presented in
       the first cycle after reset: the sub-warp and the response taken one
       cycle later, the read completed with one wait state; then a read of
       ``VERSION`` whose access phase is the first cycle after reset
   * - ``csr_basic``
     - identification and configuration values, read-only fields, unmapped
       offsets, ``IRQ_ENABLE``, counters cleared by a write

Targets
-------

Each target fails its test when it is missed. The test prints the figure on a
line that starts with ``FIGURE``.

.. list-table::
   :header-rows: 1

   * - Test
     - Target
     - Measurement
   * - ``perf_hit_rate``
     - 0.95 sub-warps per cycle or more, in and out
     - 1000 load sub-warps of one present line each, no gaps, ``writeback_ready``
       always high, from the first to the last handshake on each port
   * - ``perf_hit_latency``
     - 8 cycles or less
     - 16 single loads of present lines into an idle unit, from the dispatch
       handshake cycle to the first cycle of ``writeback_valid``, worst case
   * - ``perf_line_reads_r``, ``perf_line_reads_c``
     - one read per distinct line
     - a load of every sub-warp of 16 warps in build R or C shapes, unit-stride
       and broadcast, full and 75 % masks, memory latency 100 to 300 cycles

The figures measured on build r are below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - hit stream rate, in and out
     - 1.000, 1.000
     - 0.95 or more
   * - hit latency, worst of 16
     - 8 cycles
     - 8 cycles or less
   * - reads per distinct line, builds R and C shapes
     - 1 (40 lines each)
     - 1

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Action
   * - ``make test``
     - runs every test of the list with the other tests, as
       ``build/test/lsu-KEY.result``
   * - ``make test-lsu``
     - runs the load-store unit tests alone and prints their summary
   * - ``make build/sim/top-lsu-BUILD/built``
     - builds the testbench of one build

A key is the test name, followed by the seed when the name is listed more than
once on one build, and by ``-small`` on build small. A test is run by hand as
``build/sim/top-lsu-BUILD/sim +test=NAME +seed=SEED``, and ``+instructions=N``
changes the length of the random tests (1500 instructions by default).

Protocol models
---------------

The L1 protocol of the load-store unit and the T and D stages that read and
write its state are checked by two Murphi models in ``dv/murphi``, run by the
rumur model checker. Both work at the smallest size at which requests collide:
two warps, two lines that map to one set, two MSHRs of two targets each and a
request queue of two entries. The number of ways is the constant ``NUM_WAYS``,
and ``make model`` runs each model at one and at two ways. The target needs
the Debian package rumur, compiles the generated C with ``-O2 -mcx16`` and fails
when a model reports an error, a deadlock or an unproved liveness property.
It is not part of CI.

Each warp runs a program chosen freely by the checker, one operation at a time.
An operation is a load or a store of either line, or a barrier. A line is one
word, and its data is a version number, so a load can be checked against the
stores it must see. Stores take versions in the order in which they reach T,
which is also the order in which the memory performs them. Every load carries
a floor, the oldest version it may return: the warp's own latest store to the
line, or the latest store before the warp's latest barrier. The cache starts
empty or holding one line.

Message model
~~~~~~~~~~~~~

``gzws_lsu_messages.m`` contains the way states (INVALID, PENDING with its
MSHR, VALID), the MSHR file (FREE, WAITING, SERVING, the no-install mark and
the target list), the in-order request queue of reads and writes, the memory
side, the fill register and invalidation. Each step of the unit is atomic. T
takes the accesses in dispatch order and decides each one by the tag-stage
table. The fill installs in one step and then serves one target per step, and
the other steps of the unit and of the memory interleave freely with these.

The memory accepts the head of the request queue into a buffer of three
requests. It performs a request only when every older request to the same line
is performed, and it returns any performed request, so responses come in any
order across requests. A read may return an error, which leaves the way
INVALID and gives its targets zero data. A write may fail, which leaves memory
unchanged and is reported in its acknowledge. The model has one invalidation
command, which stops dispatch, waits until no access, load or MSHR is busy and
clears every VALID bit. The victim of a miss is any way that is not PENDING
and the MSHR is any free one, so every replacement order is covered.

Pipeline model
~~~~~~~~~~~~~~

``gzws_lsu_pipeline.m`` steps the unit one clock cycle per rule. In a cycle C
may place one access in the two-entry buffer before T, and only when the
buffer held fewer than two at the start of the cycle. The access at the head
of the buffer is in T. T reads the way states, the MSHRs, the fill register,
the request queue count and the D register as they were at the start of the
cycle and decides by the full tag-stage table, including the one-cycle wait of
a store, or of a load of a no-install line, in the install cycle of its line.
An access that hits passes to the D register and uses the data array in the
next cycle. The fill register is loaded at the end of the cycle that accepts a
read response. The cycle after that is the fill's wait cycle, in which T
already holds every access that needs D, and the install follows in the next
cycle. The fill serves one target per cycle, the first in the install cycle,
and frees its MSHR at the end of the cycle that serves the last one.
Replacement is the round-robin pointer over the ways that are not PENDING, and
the MSHR is the lowest free one.

The memory side acts between cycles. It accepts the queue head, performs
requests in per-line order and places one response at a time on the response
port, which the unit takes when its fill register was free at the start of
the cycle. Read responses may carry an error.

The constant ``INSTALL_DELAY`` sets the cycles from the accept to the install.
It is 2. At 1 the model fails, because an access that passed T in the accept
cycle and the install both use D in the next cycle.

Checks
~~~~~~

Both models check the rules in the table. A message that a state does not
expect is an error of the model: a read response for an MSHR that is not
WAITING, a write acknowledge with no write outstanding, an install into a way
that its MSHR does not own, and, in the pipeline model, two users of D in one
cycle.

.. list-table::
   :header-rows: 1

   * - Group
     - Rule
   * - ownership
     - A PENDING way is owned by exactly one WAITING MSHR of its line, and
       every WAITING MSHR owns one PENDING way.
   * - ownership
     - Reads outstanding equal WAITING MSHRs. A read counts from its queue
       entry until its install, so reads on the response port and in the fill
       register count.
   * - ownership
     - A line is in at most one way that is not INVALID.
   * - ownership
     - Every load is held by exactly one place (the buffer, the D register or
       one MSHR target) until it returns, so every target is served exactly
       once.
   * - ownership
     - A fill of an MSHR marked no-install leaves its way INVALID.
   * - data
     - A load returns a version no older than its floor, except a load served
       by an error response or of a line with a failed write.
   * - data
     - A VALID line equals memory once every write to the line is performed
       and no store hit to it is waiting for its D cycle.
   * - data
     - Once the unit is idle and every write is acknowledged, every store is
       performed (message model).
   * - order
     - The memory performs the writes to a line in the order of their
       versions, and a read sees exactly the writes queued ahead of it.
   * - deadlock
     - No state without a successor, apart from the final idle state, and
       from every state a state is reachable in which every program has ended
       and every access has returned (liveness).

Size and run time
~~~~~~~~~~~~~~~~~

The figures are from one run of ``make model`` on four threads, which took
three and a half minutes in all.

.. list-table::
   :header-rows: 1

   * - Model
     - Ways
     - Operations per warp, in total
     - States
     - Time
   * - messages
     - 1
     - 3, 4
     - 846,880
     - 36 s
   * - messages
     - 2
     - 3, 4
     - 1,540,904
     - 61 s
   * - pipeline
     - 1
     - 3, 5
     - 878,954
     - 27 s
   * - pipeline
     - 2
     - 3, 5
     - 2,565,810
     - 76 s

Five operations in the message model took more than six minutes, nearly all
of it in the liveness proof, so the message model is cut to four. Four
operations still reach a store to a PENDING line followed by a load of it, a
full target list, and a barrier after a store to a cached line when the cache
starts with that line.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

The models leave out the A, B, C, S and R stages: an access is one line and
one word, a load returns when it is served, and gather slots, lane masks, word
masks, coalescing and the return order are not modelled. They have one set,
no reset, no registers or counters, and no protocol-error path, because an
unexpected response is a model error. The message model has no cycle timing,
so it does not check D arbitration or the install cycle. The pipeline model
has no invalidation and no write errors, and it reads the targets-full and
no-install bits from the MSHR instead of the copies in the way state, so it
does not check that the copies are kept equal. Programs are limited to the
operation counts of the table.

Rules settled by the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The fill register is loaded at the end of the cycle that accepts a read
  response, T holds every access that needs D in the next cycle, and the
  install uses D in the cycle after that, two cycles after the accept.
* The install reads the MSHR's no-install bit in the install cycle, so a store
  that reaches T between the response accept and the install marks the MSHR
  and the line is left INVALID.
* A load merged in the install cycle joins the target list behind the target
  served in that cycle, and the same fill serves it later. T takes the MSHR
  index from the way state at the start of the cycle, because the install
  changes the way in that cycle.
* A load hit or a store hit stalls in T whenever the fill will use D in the
  next cycle. A store to a PENDING line never waits for the fill but does
  stall while the request queue is full.
* The response port is ready exactly when the fill register was free at the
  start of the cycle, for write acknowledges as for read data.
* An MSHR and the fill register are freed at the end of the cycle that serves
  the last target, and the next read response is accepted one cycle later at
  the earliest.
* After a write acknowledge with an error the memory contents of that line are
  undefined, and the L1 may keep the stored data.
* Invalidation clears the VALID bits while writes may still be outstanding. A
  later miss reads behind them in the request queue.
* A barrier counts a warp whose program has ended as arrived, and it opens
  only when no access of any warp is in flight.

Protocol model cases
--------------------

The Murphi models of the load-store unit found five cases (C1 to C5) in which
an earlier plan lost data or a port of the data array. Each case is a directed
test of ``tb_gzws_lsu``, and one more test covers loads and stores of every
warp on a line whose read is outstanding. The tests are in
``dv/tb/gzws_lsu_model_tests.svh`` and run on the default sizes, and four of
them also on the smallest sizes (build ``small`` of ``dv/tests/lsu_tests.list``).

The memory model can hold the read responses of one line until the test
releases them (``hold_reads`` and ``release_reads``), and a released response
is presented ahead of every other due response. A test lets the read go a set
number of cycles before or after a chosen sub-warp is taken, because the
meeting that each case needs lies inside the unit, at a depth that the ports
do not show. Each run prints what was seen at the ports: the cycles from that
sub-warp to the read response and to its record, whether the write
acknowledge came before the read data, the number of reads of the line and the
change of the stall counters. Every record is checked against the reference
model, and every test ends with the memory, counter, error and interrupt
checks of ``finish_test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Stimulus
     - Checks beyond the records
   * - ``model_install_meets_hit``
     - C1, an install meets a hit of another line in the data array
     - A and B in one set, B valid, the read of A held. Warp 1 sends sixteen
       sub-warps back to back, stores of words 0 to 3 of B and full-line
       loads of B, and the read of A is let go 0 to 10 cycles after the
       first store is taken.
     - ``STALL_FILL`` rises in at least one run, which shows that a hit of B
       waited for the install of A
   * - ``model_store_before_install``
     - C2, a store reaches T between the read response and the install
     - Warp 0 loads A (held). Warp 1 stores to A and loads A, and the read is
       let go from 10 cycles before to 10 cycles after the store is taken.
       Odd runs answer writes in one cycle, so the acknowledge can come
       before the read data. After a barrier warp 0 loads A.
     - when the store record returned before the read response, A is read a
       second time; among stores taken before the read response, some left A
       kept and some left it invalid, which shows that the sweep crossed the
       install
   * - ``model_store_in_install``
     - C3, a store reaches T in the install cycle
     - As ``model_store_before_install``, with warp 0 storing after its own
       load and warp 1 loading A after the barrier.
     - as ``model_store_before_install``
   * - ``model_load_behind_store``
     - C4, a load behind a store to a line being read
     - Warp 0 loads A (held), warp 1 stores to A, then warp 1 (second run:
       warp 2) loads A. The read is let go 50 cycles after the write
       acknowledge.
     - two reads of A, ``STALL_NO_INSTALL`` counts 50 cycles or more, and the
       load record comes after the read response
   * - ``model_store_pending_line``
     - C5, a store to a line being read leaves it invalid
     - Warp 0 loads all of A (held), warp 1 stores word 3 of A, and the read
       is let go 100 cycles after the store is taken. After a barrier both
       warps load A. The acknowledge comes before the read data in the first
       run and after it in the second.
     - two reads of A
   * - ``model_sixteen_warps_pending_line``
     - loads and stores of every warp on a line being read
     - Each warp loads one word of a line whose read is held, then stores
       another word of it. Each storing warp then loads its stored word, the
       read is let go, and after every record has returned the next warp
       loads each stored word.
     - every store record returns while the read is held, and the line is
       read twice

``MSHR_TARGETS`` limits the loads on one read, and a load accepted behind a
store to a line being read waits for that read. The sixteen warps therefore
go in groups of ``MSHR_TARGETS`` warps, each group on its own line, so that
every store of a group is taken behind loads that merged and ahead of every
load that must wait.

The check that the install, the serving of a target and a hit never use the
data array in one cycle lies inside the unit and is not made by these tests.
The tests check only what the ports show of it: the records, the stall
counters and the number of reads of each line.

Cluster testbench
-----------------

The cluster testbench ``tb_gzws_cluster`` (``dv/tb/tb_gzws_cluster.sv``) runs
the issue stage and the load-store unit together. It holds one instance of
``tb_gzws_top`` with ``STANDALONE`` and ``EXTERNAL_LSU`` set, so the issue
stage keeps its fetch model, launch driver, ALU, MUL and SFU unit models,
reference model and end-of-run checks, while its LSU port (unit index 3) is
wired to ``gzws_lsu``. The unit's memory port is wired to the memory model
``gzws_lsu_mem_model`` (``dv/tb/gzws_lsu_mem_model.sv``). The unit and the
memory model share the issue stage's clock and reset, so every reset of a test
resets all three. The memory model's reset follows by one time unit, inside
the same cycle, because the model checks the request port at the reset edge
itself and would otherwise race the unit's asynchronous reset.

The issue-stage testbench runs the test named by ``+test`` as it does alone.
With ``EXTERNAL_LSU`` set it leaves the LSU port to its parent, and it hands its
memory over at two points:

* at the start of every kernel run, including the run again after a reset
  under traffic, the memory model is cleared and loaded with the kernel's
  initial memory,
* before the end-of-run memory check, the cluster testbench polls
  ``STATUS.DRAINED`` over the unit's APB port until it is set, then copies from
  the memory model every word that the reference model holds, every word of
  the kernel's checked regions and digests and every word written at the memory
  port into the LSU model's array. The issue stage's end-of-run check then
  compares that image with the reference model's memory as for the unit model.

The build is made by ``scripts/sim_build.sh`` with ``SIM_TOP=tb_gzws_cluster``
and ``SIM_EXTRA_LIST=rtl/gzws_lsu.f``, which adds the unit's file list and its
bound checkers. ``CLUSTER_LSU_LIST`` in the Makefile names another list for the
unit. The binaries are ``build/sim/top-cluster-BUILD`` for the builds below,
made without coverage points.

Checks
~~~~~~

Besides every check of the issue-stage testbench, the cluster testbench checks
the following at the unit's ports.

.. list-table::
   :header-rows: 1

   * - Check
     - Expected value from
   * - every record matches an outstanding sub-warp of its warp in ``tag``,
       ``lane_valid`` and ``lane_row``, has ``taken`` zero, zero data in invalid
       lanes, ``write`` as the opcode table gives it and, for a load, the data of
       each valid lane
     - a shadow memory updated in the order in which ``dispatch`` accepts
       sub-warps, from the kernel's initial memory
   * - a record stays valid and unchanged until it is taken
     - the port rule
   * - ``done`` of a warp never comes while an LSU record of the warp is
       untaken
     - the records seen at the port
   * - ``dispatch_ready``, ``writeback_valid``, ``mem_request_valid``,
       ``mem_response_ready`` and ``apb_pready`` are low while ``rst_n`` is low
     - the reset rule
   * - a read of ``ID`` presented in the first cycle after each reset completes
       with 0x475A4C53 and no error
     - the register map
   * - ``STATUS.DRAINED`` is set within 20,000 cycles of the last warp's
       completion, with ``BUSY`` and ``INVALIDATING`` clear
     - the drain rule
   * - after the drain, ``LOADS`` and ``STORES`` equal the LW and SW sub-warps
       taken at the port since reset, and ``ERROR``, ``ERROR_STATUS`` and ``irq``
       show the OPCODE error of each sub-warp with another opcode and nothing else
       (the second such sub-warp sets ``OVERFLOW``)
     - the register map, and the sub-warps seen at the port
   * - the final memory image equals the shadow memory
     - the shadow memory
   * - with ``check_line_reads``, the memory port takes exactly one line read
       per distinct line that the kernel's loads read, printed as ``FIGURE
       line_reads`` and missed under that name
     - the lines of the load lanes seen at the port
   * - the memory side's own rules (requests held until taken, one read per
       line and identifier at a time, at most 255 writes outstanding)
     - ``gzws_lsu_mem_model``, whose violations fail the test

A word that several lanes of one store write with different values may hold
any of them, so a load of such a word is not compared until a store from a
single lane writes it again. The end of each run prints the loads, stores and
records checked and the load lanes left uncompared for this reason.

The testbench has its own watchdog at twice the kernel's ``max_cycles`` plus
100,000 cycles, besides the issue-stage watchdog on ``max_cycles``.

Memory knobs
~~~~~~~~~~~~

A kernel sets the memory model through ``.knob`` lines, which a ``+NAME=VALUE``
argument overrides. Read and write errors are never injected in the cluster
tests.

.. list-table::
   :header-rows: 1

   * - Knob
     - Default
     - Meaning
   * - ``memory_latency_min``, ``memory_latency_max``
     - the kernel's ``lsu_latency_min`` and ``lsu_latency_max``, else 1 and 200
     - uniform response latency in cycles
   * - ``memory_short_percent``
     - 10
     - share of responses with a latency of 1 to 8 cycles
   * - ``memory_ready_percent``
     - 90
     - share of cycles with ``mem_request_ready`` high
   * - ``memory_reorder``
     - 1
     - responses that are due return in random order
   * - ``check_line_reads``
     - unset
     - enables the line-read check above

Tests
~~~~~

``dv/tests/cluster_tests.list`` has the format of ``kernels.list``. A name is a
kernel of ``dv/tests/cases`` when that file exists, else a test of
``tb_gzws_top``. Its result is ``build/test/cluster-NAME.result`` on build R,
with ``-c`` or ``-small`` added on the other builds. ``make test`` runs and
counts them, and ``make test-cluster`` runs them alone. The list holds 17
entries that keep CI within its processor time: ``basic``, ``unit_opcodes``,
``store_load_conflict``, ``barrier_half_exited``, ``random_mixed``,
``reset_first_cycle``, ``reset_traffic`` and ``perf_cluster_slot_use`` on builds
R and C, and ``sm3_hash`` on build R. ``dv/tests/cluster_more.list`` holds the
other 44 entries described below, which ``make test-cluster-more`` runs.

.. list-table::
   :header-rows: 1

   * - Build
     - Issue stage
     - Load-store unit
   * - ``r``
     - build R
     - the defaults
   * - ``c``
     - build C
     - the defaults
   * - ``small``
     - build R
     - the smallest sizes of the specified ranges: 16 sets of 2 ways, 4 MSHRs of
       2 targets, 8 slots and a request queue of 2, so that full MSHRs, targets,
       sets, slots and queue stall the unit often

The kernels are those of the issue stage that both load and store, SM3 among
them, and the directed tests ``basic``, ``branchy``, ``barrier_exited``,
``reset_alone``, ``reset_first_cycle`` and ``reset_traffic``. Every entry runs on
builds R and C, except ``perf_group_move`` and ``sched_trap_drain``, which
check fetch-group moves and run on build C only, as in ``kernels.list``. Build
small runs the functional kernels and directed tests without issue-slot
targets, 15 entries. Tests that hold the LSU model (``err_no_entry``,
``err_group_full``, ``csr_counters``) or repeat its records
(``duplicate_last_record``) need the unit model and are not run.

Issue-slot use
~~~~~~~~~~~~~~

``perf_cluster_slot_use`` measures the issue-slot use of the specification's
cluster stream. Sixteen full warps each loop 24 times over one load and eight
ALU instructions, and the ALU instruction after the load reads its result.
Each load is unit-stride and reads lines that no earlier load read, so every
line access misses. Memory latency is uniform over 100 to 300 cycles with no
short responses and ``mem_request_ready`` always high. The measure is the issue
stage's own: ``SUBWARPS`` divided by the cycles from the first dispatch to the
last, which must be 0.70 or more (``target_slot_use``). The line-read check
confirms that every load line was read from memory exactly once.
``perf_slot_use`` runs as well, whose loads hit after the first pass.

Results
~~~~~~~

Every entry of both lists passes against the RTL of ``rtl/gzws_lsu.f``, 61
runs in all (22 on build R, 24 on build C and 15 on build small). The issue-slot figures are below, with the default cache of 64
sets, 4 ways and 32 MSHRs.

.. list-table::
   :header-rows: 1

   * - Kernel
     - Build
     - Sub-warps
     - Cycles, first to last dispatch
     - Issue-slot use
     - Line reads, distinct lines
   * - ``perf_cluster_slot_use``
     - R
     - 14,400
     - 15,149
     - 0.951
     - 1,536, 1,536
   * - ``perf_cluster_slot_use``
     - C
     - 14,400
     - 15,053
     - 0.957
     - 1,536, 1,536
   * - ``perf_slot_use``
     - R
     - 14,336
     - 15,253
     - 0.940
     - not checked
   * - ``perf_slot_use``
     - C
     - 14,336
     - 15,188
     - 0.944
     - not checked

``sm3_hash`` is the longest run, about 1.2 million cycles, which took 260 to
500 seconds on each build depending on the load of the machine. The runs of
builds R and C take about 11 minutes on two jobs, and those of build small
about 3.

The following were not run in the cluster: read and write errors of the
memory side, invalidation, the LSU counters other than ``LOADS`` and
``STORES``, and line or branch coverage, since the cluster binaries are built
without coverage points. ``make elab`` reads ``gzws_cluster``
(``dv/elab/gzws_cluster.sv``) at the defaults, which are build R's.

Mutants
-------

Rows M050 to M065 come from the draw ``scripts/mutants_draw.sh 65`` over the
nine unit files of the load-store unit, without its package and its top level.
Eight of the sixteen rows are control logic, and the table holds 33 control
rows of 65. The test column was chosen from the coverage data of the six unit
testbenches of the load-store unit, and the L1 core testbench ``lsu_core``
stands for the tags, MSHR, fill and data units, which have no testbench of
their own. A row can also name a test of the load-store unit testbench
(``lsu-NAME``), but none does. That testbench is built without the compiler
cache, and M064, pointed at ``lsu-one_lane`` in a copy of the tree outside the
repository, was killed by ``a_reads_equal_waiting`` after a build of 174 s.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
     - Caught by
   * - M050
     - the lowest free address slot found without the inversion, so a
       higher slot is taken
     - ``lsu_addr``
     - ``a_pick_lowest_free``
   * - M051
     - the address stage reported busy when its buffer is empty
     - ``lsu_addr``
     - ``a_busy``
   * - M052
     - the coalescer's output stage set valid by reset
     - ``lsu_coalesce``
     - ``a_done_for_retire``
   * - M053
     - the store word mask defaulted to ones before the word loop
     - ``lsu_coalesce``
     - survives, proved equivalent by eqy
   * - M054
     - the APB ready register set by reset
     - ``lsu_csr``
     - ``a_no_ready_in_reset``
   * - M055
     - the hit counter counting only an outcome that is both a load and a
       store hit, which never occurs
     - ``lsu_csr``
     - the counter reads compared against the testbench's counts
   * - M056
     - the column enables of the data array given to the next column
     - ``lsu_core``
     - the served line data compared against the memory model
   * - M057
     - a read response taken whenever any response is valid
     - ``lsu_core``
     - ``a_busy_bound``
   * - M058
     - the fill kept busy through a drop or a release
     - ``lsu_core``
     - ``a_ready_after_free``
   * - M059
     - the arrival bits of every gather slot set by reset
     - ``lsu_gather``
     - survives, waived
   * - M060
     - the gather pick set valid when no slot is a candidate
     - ``lsu_gather``
     - ``a_pick_one_complete``
   * - M061
     - a write acknowledge flagged as unexpected at the full count instead
       of at zero
     - ``lsu_memq``
     - ``a_protocol_error`` and the protocol error flag compared against the
       testbench's count
   * - M062
     - every MSHR entry marked as not installing when any entry is
     - ``lsu_core``
     - ``a_way_copies``
   * - M063
     - a merged target written into the next MSHR entry
     - ``lsu_core``
     - the served line data compared against the memory model, and a serve
       of lanes that no load waits for
   * - M064
     - only stalled accesses leave the tag stage
     - ``lsu_core``
     - the testbench's cycle watchdog at 200,000 cycles
   * - M065
     - an MSHR allocated on every outcome but a load miss
     - ``lsu_core``
     - ``a_alloc_with_free``

M064 hangs the first random test of the L1 core testbench. That testbench
stops at 200,000 cycles, about eight times its full run, so the row is killed
in about 2 s and not by the wall-clock limit.

The proof of M053 reads ``gzws_lsu_coalesce`` at its default sizes. The word
loop assigns every bit of the mask, so the default is never seen. M059 is
waived because the arrival bits of a slot are cleared when the slot is
allocated, and a serve or a completion names only a busy slot, which the gather
checker asserts. The reset value is therefore never read, and eqy cannot
prove this, because the registers differ from reset onwards and only the input
rules keep a serve off a free slot. With M046 and M059 the table holds the two
waivers that it may have.

``scripts/mutants_run.sh M050 ... M065`` with ``MUTANT_JOBS=4`` took 951 s of
processor time for these rows: 791 s building, 13 s running tests and 147 s
in the eqy proof of M053. A build took 18 s to 64 s, depending on the load of
the machine, which other jobs shared. In ``.ci/run``, where the compiler cache
holds the objects of the test builds, ``make mutants`` took 1,511 s of
processor time for all 65 rows.
