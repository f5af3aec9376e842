Interface specification
=======================

Guereza-WS is the issue stage of a SIMT cluster. It holds resident warps of
``WARP_WIDTH`` threads, takes decoded instructions from a fetch model, splits each
instruction into sub-warps of ``NUM_LANES`` threads, reads up to three source
operands per thread from a banked register file and dispatches each sub-warp to
one of four execution units (ALU, MUL, SFU, LSU) outside the block. The units
return one writeback record per sub-warp. The block writes results into the
register file and uses the taken bits of branch records to drive a per-warp
reconvergence stack.

The block has one clock ``clk`` and one asynchronous active-low reset ``rst_n``.
Every port is sampled and driven on the rising edge of ``clk``.

Parameters
----------

The sizes, the variant and the two scheduler wait limits are parameters of
``gzws_top``. Each instance takes its own values, so one netlist can hold
instances of different builds. Two builds are shipped, and their values are
also given as the constants ``BUILD_R`` and ``BUILD_C`` (type
``build_config_t``) of ``gzws_pkg``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Type
     - Range
     - Default
     - Build R
     - Build C
     - Meaning
   * - ``NUM_WARPS``
     - int
     - 4 to 32
     - 16
     - 16
     - 16
     - resident warps
   * - ``WARP_WIDTH``
     - int
     - 32, 64 or 128
     - 64
     - 64
     - 64
     - threads per warp
   * - ``NUM_LANES``
     - int
     - 8, 16 or 32
     - 16
     - 16
     - 16
     - threads per sub-warp
   * - ``NUM_BANKS``
     - int
     - 2, 4 or 8
     - 4
     - 4
     - 4
     - register banks per lane
   * - ``NUM_COLLECTORS``
     - int
     - 2 to 8
     - 4
     - 4
     - 8
     - operand collectors
   * - ``NUM_REGS``
     - int
     - 16, 32, 64 or 128
     - 64
     - 64
     - 64
     - registers per thread
   * - ``STACK_DEPTH``
     - int
     - 8 to 32
     - 16
     - 16
     - 16
     - reconvergence stack entries per warp, top included
   * - ``GROUP_SIZE``
     - int
     - 1 to ``NUM_WARPS``
     - ``NUM_WARPS``
     - 16
     - 4
     - warps per fetch group
   * - ``VARIANT``
     - ``gzws_pkg::variant_e``
     - ``VARIANT_R`` or ``VARIANT_C``
     - ``VARIANT_R``
     - ``VARIANT_R``
     - ``VARIANT_C``
     - sub-warp packing (see `Sub-warps`_)
   * - ``GROUP_WAIT_LIMIT``
     - int
     - 1 or more
     - 64
     - 64
     - 64
     - cycles an eligible warp outside the active fetch group waits for a pick
       before it is overdue
   * - ``CREDIT_WAIT_LIMIT``
     - int
     - 1 or more
     - 16
     - 16
     - 16
     - cycles a warp is refused for unit credits before it starves and can
       reserve its unit

``WARP_WIDTH``, ``NUM_LANES``, ``NUM_BANKS`` and ``NUM_REGS`` must be powers of
two, because the lane and row of a thread and the bank and bank address of a
register are computed from bit fields of the thread index, the warp index and
the register number. The other parameters can take any value in
their range (12 warps, 3 collectors or fetch groups of 5, for example).
``ROWS = WARP_WIDTH / NUM_LANES`` is 1 to 16.

A size that is not a power of two where one is required, ``NUM_LANES`` above
``WARP_WIDTH``, ``GROUP_SIZE`` outside 1 to ``NUM_WARPS`` or a wait limit
below 1 stops elaboration with ``$fatal``. A size outside the ranges of the
table gives an elaboration warning only, because the layout flow builds the
block below them (:doc:`physical`), and such a configuration is not covered
by the verification. slang and Yosys (``read_slang``) stop on ``$fatal``.
Verilator reports it as a ``USERFATAL`` warning, so the simulation builds make
it an error with ``-Werror-USERFATAL``.

Warps are split into fetch groups of ``GROUP_SIZE`` consecutive indices, and
when ``GROUP_SIZE`` does not divide ``NUM_WARPS`` the last group holds the
remainder. With ``GROUP_SIZE`` equal to ``NUM_WARPS`` there is one group and
the pick is a round-robin over all warps, as in build R, and this is the
default.

The defaults are build R's values, so build C is an instance that sets
``VARIANT``, ``NUM_COLLECTORS`` and ``GROUP_SIZE``. No define changes a size or
the variant. The build scripts give the top's parameters on the command line,
from ``rtl/gzws_params.mk``. Verilator takes the variant as a number
(``-GVARIANT=1``), while slang and Yosys (``read_slang``) take it only as an
item of the enumeration (``-GVARIANT=gzws_pkg::VARIANT_C``).

Thread *t* of a warp always runs on lane *t* mod ``NUM_LANES`` and belongs to
row *t* / ``NUM_LANES``. Fixed sizes: PC width 32, data width 32, opcode width
8, instruction buffer depth 2, former queue depth 4, ``READ_WAIT_MAX`` = 3,
unit credits ALU 32, MUL 32, SFU 32 and LSU 128, ``LAUNCH_WAIT_LIMIT`` = 16
cycles, and ``WRITE_SLOT_DEPTH`` = 4 write slots per bank (per lane and bank
in variant C). A PC is an instruction index. The fall-through of the
instruction at *pc* is *pc* + 1, and the all-ones PC is reserved and means "no
reconvergence PC".

Field widths below use ``WARP_W`` = clog2(``NUM_WARPS``), ``REG_W`` =
clog2(``NUM_REGS``), ``ROW_W`` = max(1, clog2(``ROWS``)), ``COUNT_W`` =
clog2(``ROWS`` + 1), ``THREAD_COUNT_W`` = clog2(``WARP_WIDTH`` + 1) and
``WG_SIZE_W`` = clog2(``NUM_WARPS`` + 1). Where ``ROWS`` = 1 a row field is one
bit wide and must be zero.

The records of the ports follow the sizes, and ``gzws_top`` declares them as
local type parameters from ``rtl/gzws_types.svh``. A module that connects to
``gzws_top`` gets the same records by declaring ``NUM_WARPS``,
``WARP_WIDTH``, ``NUM_LANES`` and ``NUM_REGS`` in its parameter list and
including the header as the last entry of that list. ``gzws_pkg`` must be
compiled first and ``rtl`` must be on the include path.

.. code-block:: systemverilog

   module cluster_issue #(
       parameter int NUM_WARPS  = 16,
       parameter int WARP_WIDTH = 64,
       parameter int NUM_LANES  = 16,
       parameter int NUM_REGS   = 64,
       `include "gzws_types.svh"
   ) (
       input fetch_instr_t fetch_instr,
       output dispatch_t [gzws_pkg::NUM_EXEC_UNITS-1:0] dispatch_subwarp
   );

Records of equal sizes declared in two modules are distinct types, but every
record is packed, so they connect bit for bit. ``dv/elab/gzws_two_builds.sv``
connects a build R and a build C instance in this way. A design that does not
use the header declares the ports as vectors of the widths given in
`Records`_.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released synchronously outside the block
   * - ``fetch_instr_valid``
     - in
     - 1
     - a decoded instruction is presented
   * - ``fetch_instr``
     - in
     - ``fetch_instr_t``
     - warp and decoded instruction
   * - ``fetch_ctrl_valid``
     - out
     - 1
     - a fetch command is presented, one cycle per command
   * - ``fetch_ctrl``
     - out
     - ``fetch_ctrl_t``
     - warp, command (START, REDIRECT, STOP) and pc
   * - ``fetch_credit_valid``
     - out
     - 1
     - one instruction-buffer credit is returned
   * - ``fetch_credit_warp``
     - out
     - ``WARP_W``
     - warp of the returned credit
   * - ``launch_valid``
     - in
     - 1
     - a launch beat is presented
   * - ``launch_ready``
     - out
     - 1
     - the beat is taken in a cycle with valid and ready
   * - ``launch_beat``
     - in
     - ``launch_beat_t``
     - header or register beat
   * - ``dispatch_valid[u]``
     - out
     - 4
     - a sub-warp is presented to unit *u*
   * - ``dispatch_ready[u]``
     - in
     - 4
     - unit *u* takes the sub-warp
   * - ``dispatch_subwarp[u]``
     - out
     - 4 x ``dispatch_t``
     - sub-warp with operands
   * - ``writeback_valid[u]``
     - in
     - 4
     - unit *u* presents a record
   * - ``writeback_ready[u]``
     - out
     - 4
     - the record is taken
   * - ``writeback_record[u]``
     - in
     - 4 x ``writeback_t``
     - result record
   * - ``done_valid``
     - out
     - 1
     - a warp has completed, one cycle per warp
   * - ``done``
     - out
     - ``done_t``
     - warp, workgroup and trapped flag
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB3 control
   * - ``apb_paddr``
     - in
     - 12
     - byte address of a 32-bit register
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``
     - out
     - 1
     - transfer completes
   * - ``apb_pslverr``
     - out
     - 1
     - unmapped address
   * - ``irq``
     - out
     - 1
     - level, a trap or protocol error is pending and enabled

Unit index *u* of the dispatch and writeback vectors is 0 for the ALU, 1 for the
MUL, 2 for the SFU and 3 for the LSU. The register map is given in
:doc:`registers`.

Records
-------

Records are packed structs of ``rtl/gzws_types.svh`` (see `Parameters`_) with
enumerated fields of ``gzws_pkg``. Fields are listed from the most significant
down.

.. list-table:: ``instr_t``, the decoded instruction
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``pc``
     - 32
     - instruction index
   * - ``unit``
     - 3
     - 0 ALU, 1 MUL, 2 SFU, 3 LSU, 4 CTRL, other values illegal
   * - ``opcode``
     - 8
     - operation, passed to the unit unchanged
   * - ``src_valid``
     - 3
     - bit *i* set when source *i* is read
   * - ``src_reg``
     - 3 x ``REG_W``
     - source registers, source 0 in the low field
   * - ``dst_valid``
     - 1
     - the instruction writes ``dst_reg``
   * - ``dst_reg``
     - ``REG_W``
     - destination register
   * - ``imm``
     - 32
     - immediate
   * - ``branch``
     - 1
     - conditional branch (ALU only)
   * - ``target``
     - 32
     - branch or jump target
   * - ``rpc``
     - 32
     - reconvergence PC of a branch

.. list-table:: Other records
   :header-rows: 1

   * - Record
     - Fields
   * - ``fetch_instr_t``
     - ``warp``, ``instr``
   * - ``fetch_ctrl_t``
     - ``warp``, ``cmd`` (2 bits: 0 START, 1 REDIRECT, 2 STOP), ``pc``
   * - ``launch_beat_t``
     - ``header`` (1), ``last`` (1), ``header_fields``, ``register_fields``
   * - ``launch_header_t``
     - ``pc`` (32), ``thread_count`` (``THREAD_COUNT_W``), ``workgroup`` (``WARP_W``),
       ``workgroup_size`` (``WG_SIZE_W``)
   * - ``launch_regs_t``
     - ``register_index`` (``REG_W``), ``row`` (``ROW_W``), ``data``
       (``NUM_LANES`` x 32, lane 0 in the low word)
   * - ``tag_t``
     - ``warp``, ``dst_reg``, ``dst_valid``, ``branch``
   * - ``dispatch_t``
     - ``opcode``, ``imm``, ``pc``, ``tag``, ``lane_valid`` (``NUM_LANES``), ``lane_row``
       (``NUM_LANES`` x ``ROW_W``), ``operand`` (3 x ``NUM_LANES`` x 32, source 0 in the low
       field)
   * - ``writeback_t``
     - ``tag``, ``lane_valid``, ``lane_row``, ``data`` (``NUM_LANES`` x 32), ``write``,
       ``taken`` (``NUM_LANES``)
   * - ``done_t``
     - ``warp``, ``workgroup``, ``trapped``

Instruction set
---------------

The block never decodes the opcode of an execution-unit instruction. It reads
the sources named by ``src_valid`` and ``src_reg``, writes ``dst_reg`` when
``dst_valid`` is set and treats ``branch`` instructions as conditional
branches. The opcodes below are the ones used by the unit models, the reference
model and the test kernels. In the tables *a*, *b* and *c* are sources 0, 1 and
2, *i* is ``imm``, shifts and rotates use the low five bits of the amount, and
all arithmetic is modulo 2\ :sup:`32`. An opcode not listed returns zero.

.. list-table:: ALU
   :header-rows: 1

   * - Opcode
     - Name
     - Result
   * - 0x00 to 0x0A
     - ADD, SUB, AND, OR, XOR, NOT, SHL, SHR, SRA, ROTL, ROTR
     - *a* + *b*, *a* - *b*, *a* & *b*, *a* | *b*, *a* ^ *b*, ~\ *a*, *a* << *b*,
       logical *a* >> *b*, arithmetic *a* >> *b*, *a* rotated left by *b*, *a*
       rotated right by *b*
   * - 0x10 to 0x1A
     - ADDI, SUBI, ANDI, ORI, XORI, (0x15 reserved), SHLI, SHRI, SRAI, ROTLI, ROTRI
     - as 0x00 to 0x0A with *i* in place of *b*
   * - 0x20 to 0x23
     - SEQ, SNE, SLT, SLTU
     - 1 when *a* = *b*, *a* ≠ *b*, *a* < *b* signed, *a* < *b* unsigned, else 0
   * - 0x30 to 0x33
     - SEQI, SNEI, SLTI, SLTUI
     - as 0x20 to 0x23 with *i* in place of *b*
   * - 0x28
     - SEL
     - *a* when *c* ≠ 0, else *b*
   * - 0x29
     - ADD3
     - *a* + *b* + *c*
   * - 0x2A
     - XOR3
     - *a* ^ *b* ^ *c*
   * - 0x2B
     - ANDN
     - *a* & ~\ *b*
   * - 0x2C
     - MAJ
     - (*a* & *b*) | (*a* & *c*) | (*b* & *c*)
   * - 0x2D
     - CHOOSE
     - (*a* & *b*) | (~\ *a* & *c*)
   * - 0x40
     - MOVI
     - *i*
   * - 0x41
     - MOV
     - *a*
   * - 0x42
     - TID
     - thread index in the warp, ``lane_row`` x ``NUM_LANES`` + lane
   * - 0x50 to 0x55
     - BEQ, BNE, BLT, BGE, BLTU, BGEU
     - branch condition *a* = *b*, *a* ≠ *b*, *a* < *b* signed, *a* ≥ *b* signed,
       *a* < *b* unsigned, *a* ≥ *b* unsigned
   * - 0x58 to 0x5D
     - BEQI, BNEI, BLTI, BGEI, BLTUI, BGEUI
     - as 0x50 to 0x55 with *i* in place of *b*

.. list-table:: MUL, SFU and LSU
   :header-rows: 1

   * - Unit
     - Opcode
     - Name
     - Result
   * - MUL
     - 0x00
     - MULLO
     - low 32 bits of *a* x *b*
   * - MUL
     - 0x01
     - MULHU
     - high 32 bits of the unsigned product
   * - MUL
     - 0x02
     - MULHS
     - high 32 bits of the signed product
   * - MUL
     - 0x03
     - MAD
     - low 32 bits of *a* x *b* + *c*
   * - SFU
     - 0x00 to 0x03
     - CLZ, POPC, BREV, BSWAP
     - leading zeros of *a* (32 for zero), ones in *a*, *a* bit-reversed, *a*
       byte-reversed
   * - LSU
     - 0x00
     - LW
     - the memory word at byte address *a* + *i*
   * - LSU
     - 0x01
     - SW
     - stores *b* at byte address *a* + *i*, no destination

The LSU model's memory is word-addressed by the byte address divided by four,
and a word that was never stored reads as zero. A branch is an ALU
instruction with ``branch`` set and ``dst_valid`` clear. The ``branch`` flag of
any other unit's instruction is ignored, and its records carry a clear branch
bit in the tag. Its ``target`` is the
taken PC and ``rpc`` the PC at which its paths reconverge (usually the
immediate post-dominator).

.. list-table:: CTRL
   :header-rows: 1

   * - Opcode
     - Name
     - Action
   * - 0x00
     - NOP
     - none
   * - 0x01
     - JMP
     - the whole active mask continues at ``target``
   * - 0x02
     - EXIT
     - the active threads exit
   * - 0x03
     - BAR
     - the warp waits at its workgroup barrier
   * - others
     - illegal
     - illegal-instruction trap

CTRL instructions retire in the block and are never dispatched. Their
register, immediate and ``branch`` fields are ignored. An instruction whose
``unit`` is 5 to 7 is illegal.

Execution model
---------------

Each warp runs one instruction stream. An instruction executes for the warp's
active mask (see `Reconvergence stack`_). Within a thread, execution is
sequential: every source operand of a dispatched sub-warp carries the value
written by the latest earlier instruction of that thread, and never a value of a
later one. Threads of different warps share only memory, and the block gives no
order between the memory operations of different warps except through a
barrier.

Sub-warps
~~~~~~~~~

An execution-unit instruction with active mask *M* is dispatched as *k*
sub-warps. Every active thread appears in exactly one of them, and no other
thread appears.

* Variant R: one sub-warp for each row *r* with a non-empty part of *M*, in
  ascending row order. Lane *l* is valid when thread *r* x ``NUM_LANES`` + *l* is
  active, and every ``lane_row`` entry is *r*. *k* is the number of non-empty
  rows.
* Variant C: *k* is the largest number of active threads in any lane column
  (the threads of one lane). In the *j*-th sub-warp each lane carries the
  *j*-th lowest active row of its column, or is invalid when its column has
  fewer than *j* active threads. ``lane_row`` gives each lane's row.

``lane_row`` of an invalid lane is zero in variant C and equals the
sub-warp's row in variant R. The operand of an invalid lane or of a source
whose ``src_valid`` bit is clear is zero.

Ordering at the dispatch ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sub-warps of one warp for the ALU, MUL and SFU may be dispatched in any order,
also across instructions. LSU sub-warps of one warp are dispatched in program
order, and within one instruction in the order given above. Sub-warps of
different warps may interleave freely.

Fetch interface
---------------

The fetch model runs one instruction stream per warp. A START or REDIRECT
command sets the warp's stream to ``pc`` and gives the fetch model two credits
for that warp, replacing any it held. The fetch model presents the warp's
instructions in stream order (*pc*, *pc* + 1, ...) with ``instr.pc`` set, one
per credit, at most one instruction per cycle over all warps and with any
delay. Each ``fetch_credit_valid`` gives it one more credit for
``fetch_credit_warp``, which it may spend in the same cycle. STOP ends the
stream and leaves the fetch model no credit until the next START.

The block presents at most one fetch command per cycle and never presents a
credit and a command of the same warp in the same cycle. Instructions of a warp
presented in the cycle of its command, or in the cycle before, are dropped
without an error, whatever credits the fetch model held. The fetch model presents
only new-stream instructions of the warp from the cycle after the command. A
credit is returned each time an instruction leaves the buffer by issue, except
while a control-flow instruction of the warp (an ALU instruction with the
branch flag, or a JMP or EXIT) is in its buffer or has issued and is not yet
resolved. The block then holds the credit, because an instruction fetched with
it would lie past the control flow and be flushed by a redirect. A BAR holds no
credit. Held credits are returned when the warp's control flow has resolved
without a command, at most one credit per cycle over all warps, ahead of the
credit of that cycle's issue, which is then held in turn. Every held credit of
a warp goes back within 2 x ``NUM_WARPS`` cycles of its hold condition becoming
false, as long as it stays false. A command for the warp drops its held
credits, since it gives the fetch model two new credits. The credits returned
after a command therefore always belong to the new stream. An instruction of a
stopped warp is dropped without error. An instruction for a
warp that has not been started since reset, or for a running warp without a
credit, is dropped and sets a protocol-error bit (see `Errors and traps`_).

Launch interface
----------------

A launch is a header beat followed by zero or more register beats, with
``last`` set on the final beat. ``header`` is set on the header beat only.
The source holds ``launch_valid`` and the whole beat, unused fields included,
stable until ``launch_ready``.

The header gives the start PC, the thread count (1 to ``WARP_WIDTH``; threads 0
to count - 1 are active), the workgroup index (0 to ``NUM_WARPS`` - 1) and the
workgroup size in warps (1 to ``NUM_WARPS``). The headers of one workgroup must
be presented one after the other. The first header of a workgroup reserves
slots for the whole workgroup and is held (``launch_ready`` low) until that
many unreserved slots are free. Each header of the workgroup takes the lowest
reserved slot of the workgroup, so with free slots the warps of a workgroup get
ascending slot numbers. A workgroup index is in use from its first header until
all its warps have completed.

``launch_ready`` is a one-cycle pulse given after the beat on the port has been
checked, so the port takes at most one beat every two cycles. A new workgroup
reserves the lowest free slots. When a header has several faults, the error
bit reported is the first that applies in this order: a size or thread count
out of range (``LAUNCH_BAD_HEADER``), another workgroup partly launched
(``LAUNCH_INTERLEAVED``), a size that differs from the workgroup in use
(``LAUNCH_BAD_HEADER``), every warp of the workgroup already launched
(``LAUNCH_GROUP_FULL``). A warp completion in the cycle a header is taken
frees its slot only after that header has been judged. A dropped register beat
that has ``last`` set still ends the launch, and the warp starts. Two warps can
start in consecutive cycles.

A register beat writes one register of one row of the new warp. Lane *l* of
``data`` goes to thread ``row`` x ``NUM_LANES`` + *l*, for every lane whatever
the thread count. Registers that no beat writes have unknown contents. After the
last beat has been written, the warp starts: its base stack entry is set and a
START command with the start PC is presented on the fetch port. A beat may wait
several cycles for its register bank.

Dispatch and writeback
----------------------

Both directions use valid/ready. A dispatch port holds ``dispatch_valid`` and
the payload stable until ``dispatch_ready``. A valid output and its payload
never depend on the ready of the same cycle. A unit may hold
``dispatch_ready`` low for any time.

A unit returns exactly one record for each sub-warp it took, after at least one
cycle and in any order, on its own writeback port. The record carries the tag,
``lane_valid`` and ``lane_row`` of the sub-warp unchanged, ``data`` for each
valid lane, ``write`` equal to ``tag.dst_valid`` and not ``tag.branch``, and for
a branch the ``taken`` bit of each valid lane. Data and taken bits of invalid
lanes are ignored. A unit holds ``writeback_valid`` and the record stable until
``writeback_ready``. The block may hold ``writeback_ready`` low for any time. A
record that writes registers is taken when every register bank it writes has a
free write slot, and each bank then performs its own writes, so the lanes of one
record may be written in different cycles. A record is complete when its last
lane is written. Records taken on one port are retired in the order they were
taken, at most one per cycle, and only a retired record counts as returned for
the scoreboard, the unit's credit, warp completion and barriers. A branch record
or a record without a write writes no bank and retires in its port's order like
the others.

Every unit must be able to hold the sub-warps that the block may send it: at
most 32 outstanding sub-warps for the ALU, MUL and SFU and 128 for the LSU,
counted from dispatch to the acceptance of the record.

Reconvergence stack
-------------------

Each warp has a stack of entries {pc, rpc, mask}. At start the stack holds one
base entry {start pc, none, initial mask} and the warp's exited set is empty.
The active mask is the top entry's mask less the exited set. The warp's stream
runs at the top entry, and the top's pc is the stream's current position.

Branches
~~~~~~~~

A branch is issued with the active mask *M*. Its result is known when the
records of all its sub-warps have returned. With *T* the set of threads whose
``taken`` bit is set:

* *T* is empty: nothing changes and the stream continues at pc + 1.
* *T* = *M*: the stream is redirected to ``target``. The stack does not change.
* Otherwise the branch diverges. Let *N* = *M* less *T*, and the paths be the
  taken path {``target``, ``rpc``, *T*} and the not-taken path
  {pc + 1, ``rpc``, *N*}. A path whose pc equals ``rpc`` is not pushed.

  * If ``rpc`` equals the top entry's rpc, the top entry is removed and the
    remaining paths are pushed, taken path first.
  * Otherwise the top entry becomes {``rpc``, old top rpc, *M*} and the
    remaining paths are pushed above it, taken path first.

  The not-taken path, when pushed, is the new top and runs first without a
  redirect. When only the taken path is pushed, the stream is redirected to
  ``target``. When neither is pushed the stream continues at the top entry's
  pc, which is pc + 1 unless the top entry was removed.

A push that would make the stack hold more than ``STACK_DEPTH`` entries raises
the stack-overflow trap (see `Errors and traps`_) and leaves the stack as it
was. The warp issues nothing while a branch is unresolved.

Reconvergence and pops
~~~~~~~~~~~~~~~~~~~~~~

When the stream reaches the top entry's rpc, and no branch, pop or redirect of
the warp is pending, the top entry is popped. Entries whose mask is empty after
the exited set is removed are popped too. The new top's pc becomes the stream
position. If it equals the rpc reached, the stream continues without a redirect,
otherwise the stream is redirected to the new top's pc. The instruction at the
rpc is not executed before the pop. Note that a warp whose top rpc is none never
pops, so a PC equal to an rpc field of an entry that was popped earlier has no
effect.

Other control instructions
~~~~~~~~~~~~~~~~~~~~~~~~~~

* JMP redirects the stream to ``target`` without a push.
* EXIT adds the active mask to the exited set and pops as above. There is no
  rpc to compare with after an EXIT, so the stream is redirected to the new
  top's pc unless the instruction after the EXIT is already at the head of the
  warp's buffer with that pc. Such a redirect may therefore name the pc the
  stream would have reached anyway. It changes fetch timing only, never the
  issue trace. When the base entry's mask is empty after the exited set is
  removed, or when the stack is empty, the warp has finished. It stops
  fetching (STOP), completes once every record of its dispatched sub-warps has
  returned, and presents ``done`` with ``trapped`` clear. Its slot is then free
  for a new launch.
* BAR makes the warp wait at its workgroup's barrier. The warp counts as
  arrived once every record of its dispatched sub-warps has returned. The
  barrier opens when the number of arrived warps plus the number of completed
  warps of the workgroup equals the workgroup size. A warp that exits or traps
  counts as completed once its records have returned. Every waiting warp then
  continues at pc + 1 and the arrived count is cleared.
* NOP does nothing.

Issue trace
~~~~~~~~~~~

The issue trace of a warp is the sequence of (pc, active mask) of the
instructions it executes. It follows from the kernel, the initial registers and
the rules above alone, and is the same for every timing of the fetch model,
the units and the other warps, except where the kernel lets warps communicate
through memory without a barrier.

Errors and traps
----------------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
     - Report
   * - push beyond ``STACK_DEPTH``
     - the warp issues nothing more, stops fetching, completes after its records return
     - stack-overflow trap, ``done.trapped`` set
   * - CTRL opcode above 3 or ``unit`` 5 to 7
     - as above
     - illegal-instruction trap, ``done.trapped`` set
   * - instruction for a warp not started since reset
     - dropped
     - error bit ``FETCH_DEAD_WARP``
   * - instruction for a running warp without a credit
     - dropped
     - error bit ``FETCH_NO_ENTRY``
   * - record for a warp none of whose records is still to be taken
     - taken and dropped
     - error bit ``RECORD_IDLE_WARP``
   * - header with size 0 or above ``NUM_WARPS``, thread count 0 or above
       ``WARP_WIDTH``, or a size that differs from the size of the workgroup in use
     - header and its register beats dropped
     - error bit ``LAUNCH_BAD_HEADER``
   * - header for a workgroup in use whose warps have all been launched
     - header and its register beats dropped
     - error bit ``LAUNCH_GROUP_FULL``
   * - header of another workgroup while a workgroup is partly launched
     - header and its register beats dropped
     - error bit ``LAUNCH_INTERLEAVED``
   * - register beat where a header is expected, header where a register beat is
       expected, or a row not below ``ROWS``
     - that beat dropped, a launch in progress continues
     - error bit ``LAUNCH_BEAT_ORDER``

A trap records the PC of the instruction that caused it. The first trap is
held in the trap registers until cleared and later traps set an overflow bit.
Error bits are sticky until written with one. ``irq`` is high while an
enabled trap or error bit is set. A record counts as still to be taken from
the issue of its instruction until the block takes it, so a repeated last
record of a warp is dropped with ``RECORD_IDLE_WARP`` even while the first
copy's writes are still held. A duplicated record for a warp that still has
other records to be taken is not detected, and corrupts that warp's
completion and scoreboard state.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - read and write of one register bank in one cycle
     - the write goes first, unless the read has waited ``READ_WAIT_MAX`` cycles
   * - two reads of one bank
     - the older sub-warp first
   * - two records writing one bank
     - round-robin among units into the bank's write slots, and each bank
       writes its slots in the order they were filled
   * - launch register write and unit records on one bank
     - the launch write is made lane by lane, and a lane takes the bank only
       when no unit record waits to write it in that lane, until the write has
       waited ``LAUNCH_WAIT_LIMIT`` cycles; then its remaining lanes go ahead of
       unit records but not ahead of a read that has waited ``READ_WAIT_MAX``
       cycles
   * - several records of one port complete in one cycle
     - they retire in the order they were taken, one per cycle
   * - read and write of one register of one thread
     - cannot happen: a read waits for every earlier write, and a write waits
       for every earlier read of its register
   * - command and arriving instruction of one warp
     - the instruction is dropped
   * - command and credit of one warp
     - the credit is not presented; the command gives two new credits
   * - command and credits held behind control flow
     - the held credits are dropped; the command gives two new credits
   * - held credit and the credit of an issue in one cycle
     - the held credit is presented, and the issue's credit is held for its
       own warp
   * - two warps eligible in one cycle
     - round-robin among the warps of the active fetch group, the holders of a
       unit reservation and the overdue warps, or among all warps when none of
       those can be picked. The two round-robins keep separate orders.
   * - a warp eligible outside the active fetch group
     - picked when no warp of the first round-robin can be picked. After
       ``GROUP_WAIT_LIMIT`` cycles without a pick it is overdue and joins the
       first round-robin, and the active group stays.
   * - every live warp of the active fetch group waiting on a load result or
       at a barrier, or stopped
     - the next group with a live warp, in warp-index order, becomes active
   * - two complete sub-warps for one unit
     - the older first, except as `Ordering at the dispatch ports`_ requires
   * - EXIT while the warp's sub-warps are in the block or the units
     - they complete normally; the warp completes after the last record
   * - a warp waiting for credits that others keep taking
     - after ``CREDIT_WAIT_LIMIT`` cycles of waiting, the unit is reserved for it
   * - records of several units in one cycle
     - each is taken when every bank it writes has a free slot; the order is
       free
   * - launch header and free slots
     - the header waits until its workgroup fits
   * - traps of two warps in one cycle
     - one is recorded, the other sets the overflow bit, and which one is free
   * - trap and clear of the trap record in one cycle
     - the clear applies first, then the new trap is recorded

Reset
-----

Reset clears every control register of the block. Register-file and stack
contents are not reset and nothing depends on them before it is written. Every
ready and valid output is low while ``rst_n`` is low and rises no earlier than
the first rising edge of ``clk`` after ``rst_n`` rises. A launch beat or APB
access presented in the first cycle after reset is therefore held one cycle and
then taken. Work in flight at reset is lost, and the fetch model and the unit
models must be reset together with the block.

Performance
-----------

The figures below are measured at the ports of the shipped builds. An issue is
a sub-warp written into an operand collector (counted by the ``SUBWARPS``
register). A rate is the number of issues divided by the cycles from the first
to the last dispatch of the stream.

.. list-table::
   :header-rows: 1

   * - Figure
     - Stream
     - Target
   * - issue rate
     - two-source ALU instructions with random source and destination
       registers and no dependence inside a warp, 8 or more ready warps,
       units always ready, at full masks, one-row masks and scattered masks
       (a quarter of the threads active, one per lane in a random row)
     - 0.9 sub-warps per cycle or more
   * - collect latency
     - the same stream with writebacks presented on about half of the cycles,
       counted from the cycle a sub-warp enters a collector to the cycle it is
       complete and can be dispatched (internal, measured in the operand-path
       testbench and at the top level)
     - median 2 cycles or less, 99th percentile 6 or less
   * - issue-slot use
     - 16 full warps, each looping over eight ALU instructions and one load,
       the ALU instruction after the load reading its result, load latency
       uniform over 100 to 300 cycles
     - 70 % of cycles or more

Scheduler wait bound
~~~~~~~~~~~~~~~~~~~~

A warp is ready when its buffer head is valid, the reconvergence unit reports
it ready and live, and the head passes the scoreboard. A ready warp stays
ready until it is picked. It is picked after at most

   *W* = 2 + ``GROUP_WAIT_LIMIT`` + ``CREDIT_WAIT_LIMIT`` +
   (``CREDIT_WAIT_LIMIT`` + 1) *P* + (``NUM_WARPS`` - 1)(*T* + 3) + 2 + *T*

cycles in which it is ready and not picked, where

   *P* = (``NUM_WARPS`` + 1)(*Q* + 1) and
   *T* = ``ROWS`` *B* + *P*,

provided that the units and the former meet two bounds:

* a unit with charged credits (fewer free credits than its total) returns a
  credit in every *B* consecutive cycles,
* a full former queue pops an entry in every *Q* consecutive cycles.

At the shipped sizes *W* = 129 + 561 (*Q* + 1) + 64 *B*, which is 1315 cycles
for *B* = *Q* = 1. The bound holds for both builds. In build R, with one fetch
group, no warp is ever outside the priority set.

Load-store unit
---------------

The load-store unit ``gzws_lsu`` is a separate top that serves the issue
stage's LSU dispatch and writeback ports. It takes one LSU sub-warp per cycle,
groups the lanes of each sub-warp into accesses of one cache line each, serves
loads from a non-blocking write-through L1 data cache and returns exactly one
writeback record per sub-warp. Misses and every store go to the next memory
level through one request port, and the answers come back through one response
port. The unit has the issue stage's ``clk`` and ``rst_n``.

A line is ``NUM_LANES`` 32-bit words (64 bytes at 16 lanes), aligned to its
size. Addresses are 32-bit byte addresses, and the low two bits of every address
are ignored, so every access is one word.

LSU parameters
~~~~~~~~~~~~~~

``NUM_WARPS``, ``WARP_WIDTH``, ``NUM_LANES`` and ``NUM_REGS`` must equal those of
the issue stage, because they size the dispatch and writeback records. The
others size the cache.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``L1_SETS``
     - 16 to 128, power of two
     - 64
     - cache sets
   * - ``L1_WAYS``
     - 2 to 8, power of two, ``L1_SETS`` x ``L1_WAYS`` at most 512
     - 4
     - ways per set
   * - ``NUM_MSHRS``
     - 4 to 32, power of two
     - 32
     - line reads outstanding (miss status holding registers)
   * - ``MSHR_TARGETS``
     - 2 to 16
     - 8
     - line accesses of loads waiting on one line read
   * - ``NUM_SLOTS``
     - 8 to 128, power of two
     - 64
     - sub-warps accepted whose record has not yet been returned
   * - ``MEM_QUEUE_DEPTH``
     - 2 to 8
     - 4
     - entries of the memory request queue

The default cache holds 64 sets x 4 ways x 64 bytes (16 KB). Sizes outside the
ranges elaborate with a warning.

LSU ports
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - the issue stage's clock and reset
   * - ``dispatch_valid``, ``dispatch_ready``
     - in, out
     - 1
     - LSU sub-warp handshake
   * - ``dispatch_subwarp``
     - in
     - ``dispatch_t``
     - opcode, ``imm``, tag, lane valid, lane row; operand 0 is the base
       address, operand 1 the store data
   * - ``writeback_valid``, ``writeback_ready``
     - out, in
     - 1
     - record handshake
   * - ``writeback_record``
     - out
     - ``writeback_t``
     - one record per accepted sub-warp
   * - ``mem_request_valid``, ``mem_request_ready``
     - out, in
     - 1
     - memory request handshake
   * - ``mem_request``
     - out
     - ``mem_request_t``
     - line read or line write
   * - ``mem_response_valid``, ``mem_response_ready``
     - in, out
     - 1
     - memory response handshake
   * - ``mem_response``
     - in
     - ``mem_response_t``
     - read data or write acknowledge
   * - ``apb_*``
     - 
     - 
     - APB3 register port, as the issue stage's, with the map of
       :doc:`registers` (load-store unit chapter)
   * - ``irq``
     - out
     - 1
     - an enabled error bit is set

.. list-table:: Memory records (``gzws_lsu_types.svh``)
   :header-rows: 1

   * - Record
     - Field
     - Width
     - Meaning
   * - ``mem_request_t``
     - ``write``
     - 1
     - 1 for a line write, 0 for a line read
   * - 
     - ``line``
     - ``LINE_W`` = 30 - log2(``NUM_LANES``)
     - line address, the byte address divided by 4 x ``NUM_LANES``
   * - 
     - ``mshr``
     - log2(``NUM_MSHRS``)
     - read: identifier that the response returns; write: zero
   * - 
     - ``word_mask``
     - ``NUM_LANES``
     - write: the words of the line to write; read: zero
   * - 
     - ``data``
     - ``NUM_LANES`` x 32
     - write: word *w* of the line in element *w*; read: zero
   * - ``mem_response_t``
     - ``write``
     - 1
     - 1 for a write acknowledge, 0 for read data
   * - 
     - ``mshr``
     - log2(``NUM_MSHRS``)
     - read data: the identifier of the request; acknowledge: ignored
   * - 
     - ``error``
     - 1
     - the request failed
   * - 
     - ``data``
     - ``NUM_LANES`` x 32
     - read data: the line, word *w* in element *w*; acknowledge: ignored

Every handshake is valid/ready: a transfer happens in a cycle with both high.
A valid output stays high with its record unchanged until it is taken. A valid
output and its payload never depend on the ready of the same cycle. The unit
never makes ``dispatch_ready`` or ``mem_response_ready`` depend on the valid
signal or record of the same cycle.

Loads and stores
~~~~~~~~~~~~~~~~

The address of lane *l* is ``operand[0][l]`` + ``imm`` modulo 2\ :sup:`32`.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Effect
     - Record
   * - 0x00
     - LW
     - each valid lane reads the word at its address
     - ``data[l]`` is the word read by lane *l*; ``write`` = ``tag.dst_valid``
   * - 0x01
     - SW
     - each valid lane writes ``operand[1][l]`` to the word at its address
     - ``data`` zero; ``write`` = 0
   * - others
     - illegal
     - no memory access; the OPCODE error is recorded
     - ``data`` zero; ``write`` = ``tag.dst_valid``

``tag.branch`` is clear on every LSU sub-warp. Every record carries the
sub-warp's ``tag``, ``lane_valid`` and ``lane_row`` unchanged, ``taken`` zero,
and zero data in every invalid lane. A sub-warp with no valid lane makes no
access and returns its record. Records return in any order, one per accepted
sub-warp.

Memory order
~~~~~~~~~~~~

Sub-warps take effect one at a time in the order ``dispatch`` accepted them. A
load lane therefore returns the value of the last store accepted before its
sub-warp that wrote its word, or the word's value in memory when no accepted
store wrote it. When several lanes of one store write one word, the value of one
of them is stored, and which one is free. This holds between warps as well as
within one, so a store whose record has returned is seen by every load accepted
after it. The exceptions are a read error (see `LSU errors`_), and memory that
something other than this unit writes, which the unit never sees in lines that
it holds until an invalidation.

The cache is write-through with no allocation on a store miss: every store
reaches memory as line writes, and a line is read from memory only for a load.

Memory side
~~~~~~~~~~~

Each sub-warp is split into line accesses. The lowest valid lane not yet served
leads an access, and every remaining valid lane whose address lies in the same
line joins it, so a sub-warp whose lanes fall in *k* lines makes *k* accesses,
in the order of their leading lanes. A store access makes one write request
with the words its lanes write. A load access that misses makes at most one
read request: accesses of any sub-warp, of any warp, to a line whose read is
queued or outstanding wait for that read, up to ``MSHR_TARGETS`` accesses per
read, and the unit reads no line twice while one read of it is queued or
outstanding. At most ``NUM_MSHRS`` reads are queued or outstanding.

Requests leave in the order in which the unit decided them, which is the memory
order above. The memory side must keep these rules:

* it performs requests to one line in the order it accepted them,
* it returns exactly one response per request, in any order across requests,
  with the ``mshr`` of the read it answers,
* it may hold ``mem_request_ready`` low for any time, but must never hold a
  response back until it accepts a later request.

A request is queued from the cycle in which the unit decides it, and
outstanding from the cycle in which the memory side takes it until the cycle
in which the unit takes its response. A response may therefore be taken in
the cycle of its request's handshake. A response naming a read that is only
queued answers no outstanding read and is dropped (see `LSU errors`_).

The unit may hold ``mem_response_ready`` low while it installs a line and
serves the accesses waiting on it, and always raises it again without any
action of the memory side. At most 255 writes are outstanding: a write waits in
the queue while 255 acknowledges are owed.

Invalidation and drain
~~~~~~~~~~~~~~~~~~~~~~

Writing 1 to ``CONTROL.INVALIDATE`` invalidates the whole cache. The unit
stops accepting sub-warps (``dispatch_ready`` falls within two cycles), waits
until every accepted sub-warp has returned its record and no line read is
outstanding, clears every line in one cycle and then accepts again. Writes
may still be queued or unacknowledged at that time. Loads accepted afterwards
read memory again, behind those writes. ``STATUS.DRAINED`` is set when no
sub-warp is in the unit, no request is queued or outstanding and every write
has been acknowledged. Software polls it before it tells another agent that
its stores are in memory.

LSU errors
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - read response with ``error``
     - every load lane waiting on the read gets zero data; the line is not
       kept, so a later load reads it again; READ error recorded with the line
       address
   * - write acknowledge with ``error``
     - WRITE error recorded; the words of that write are undefined in memory,
       and a line that the unit holds may keep the stored values
   * - read response whose ``mshr`` names no outstanding read, or an
       acknowledge with no write outstanding
     - dropped; PROTOCOL error recorded
   * - opcode other than LW and SW
     - no access, the record returns with zero data; OPCODE error recorded

Every record returns whatever errors occur, so the issue stage never waits on
an error. The register manual gives the error record and the interrupt.

Where LSU requests meet
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - store, then load of the same word, any warps
     - the load returns the store's value (acceptance order)
   * - two loads of one line while its read is outstanding
     - one read; both are served when it returns
   * - store to a line whose read is outstanding
     - the store never waits for the read, and its write is queued behind it.
       Loads accepted before the store get the data read. Loads accepted after
       it get the stored value, either from a second read behind the write or,
       when the line was installed before the store reached it, from the line
       that the store updated. Which of the two happens depends on the cycle
       and is free.
   * - several lanes of one store on one word
     - one of their values is stored, which one is free
   * - more loads on one outstanding read than ``MSHR_TARGETS``, more misses
       than ``NUM_MSHRS``, every way of a set waiting on a read, or a full
       request queue
     - the unit waits; later sub-warps wait behind it
   * - line install and an access to another line
     - the install goes first, the access waits
   * - several records ready in one cycle
     - returned one per cycle, round-robin; the order is free
   * - invalidation and reads outstanding
     - the invalidation waits until every read has returned and been served

LSU reset
~~~~~~~~~

Reset clears every control register, every line and every slot. The column RAMs
of the data array are not reset and nothing depends on their contents before a
line is installed. ``dispatch_ready``, ``writeback_valid``,
``mem_request_valid`` and ``mem_response_ready`` are low while ``rst_n`` is low
and rise no earlier than the first rising edge of ``clk`` after it rises, so a
sub-warp or response presented in the first cycle after reset is taken one cycle
later. Work in flight at reset is lost, and the memory side must be reset with
the unit. The unit and the issue stage share their reset.

LSU performance
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Stream
     - Target
   * - hit stream rate
     - load sub-warps whose lanes read one line each, every line present,
       ``writeback_ready`` always high
     - 0.95 sub-warps per cycle or more, in and out
   * - hit latency
     - a load of one line that is present, into an idle unit, from the cycle
       ``dispatch`` takes it to the cycle ``writeback_valid`` rises
     - 8 cycles or less
   * - line reads
     - a load of a full warp (all sub-warps) with unit-stride or broadcast
       addresses, on builds R and C
     - one read per distinct line
   * - issue-slot use with the issue stage
     - 16 full warps, each looping over eight ALU instructions and one
       unit-stride load that misses, memory latency uniform over 100 to 300
       cycles, builds R and C
     - 70 % of cycles or more
