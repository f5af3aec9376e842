Registers
=========

The block has one APB3 slave port with 32-bit registers at word offsets in a
window of 2\ :sup:`CSR_ADDR_W` bytes (4 KB with ``CSR_ADDR_W`` = 12). The C
header ``include/gzws_regs.h`` gives the same offsets, masks and shifts.

Every transfer has exactly one wait state. The block samples the address, the
write flag and the write data in the first cycle of the access phase, performs
the write at the end of that cycle, and asserts ``apb_pready`` for one cycle in
the next one, together with ``apb_prdata`` and ``apb_pslverr``. A read returns
the register value of the first access cycle. The data of a write response is
zero.

An offset that is not in the map below, including an offset that is not a
multiple of four, completes with ``apb_pslverr`` set and read data zero, and a
write to it has no effect. A write to a read-only register or field is ignored
without an error. Bits not listed read as zero.

Register map
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x475A5753
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - register map version 1.0
   * - 0x008
     - ``CONFIG0``
     - RO
     - build
     - warp, lane and bank sizes
   * - 0x00C
     - ``CONFIG1``
     - RO
     - build
     - collector, register, stack and group sizes, variant
   * - 0x010
     - ``WARP_LIVE``
     - RO
     - 0
     - live warps
   * - 0x020
     - ``TRAP_STATUS``
     - W1C, RO
     - 0
     - trap record status and cause
   * - 0x024
     - ``TRAP_WARP``
     - RO
     - 0
     - warp of the recorded trap
   * - 0x028
     - ``TRAP_PC``
     - RO
     - 0
     - PC of the recorded trap
   * - 0x030
     - ``ERROR``
     - W1C
     - 0
     - sticky protocol-error bits
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0x3
     - interrupt sources
   * - 0x040
     - ``SUBWARPS``
     - RW
     - 0
     - issued sub-warp count
   * - 0x044
     - ``IDLE_CYCLES``
     - RW
     - 0
     - idle issue-slot count

Identification and configuration
--------------------------------

``ID`` holds the ASCII characters "GZWS" and ``VERSION`` holds major version 1
in bits 31:16 and minor version 0 in bits 15:0. The configuration registers
give the parameters of the build.

.. list-table:: CONFIG0
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 7:0
     - ``NUM_WARPS``
     - resident warps
   * - 15:8
     - ``WARP_WIDTH``
     - threads per warp
   * - 23:16
     - ``NUM_LANES``
     - lanes, the sub-warp width
   * - 31:24
     - ``NUM_BANKS``
     - register banks per lane

.. list-table:: CONFIG1
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 7:0
     - ``NUM_COLLECTORS``
     - operand collectors
   * - 15:8
     - ``NUM_REGS``
     - registers per thread
   * - 23:16
     - ``STACK_DEPTH``
     - reconvergence stack entries per warp
   * - 30:24
     - ``GROUP_SIZE``
     - warps per fetch group
   * - 31
     - ``VARIANT``
     - sub-warp packing, 0 for variant R and 1 for variant C

Warp status
-----------

Bit *w* of ``WARP_LIVE`` is set while warp slot *w* is live, from the start of
its warp until it completes. Bits ``NUM_WARPS`` and above read as zero.

Traps
-----

The first trap after ``TRAP_STATUS.VALID`` was cleared is recorded with its
cause, warp and PC. A trap that arrives while ``VALID`` is set is not recorded
and sets ``OVERFLOW`` instead. Writing one to ``VALID`` clears it and clears
``CAUSE``, ``TRAP_WARP`` and ``TRAP_PC`` to zero, so the next trap is
recorded.

.. list-table:: TRAP_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - ``VALID``
     - W1C
     - a trap is recorded
   * - 1
     - ``OVERFLOW``
     - W1C
     - a trap arrived while ``VALID`` was set
   * - 5:4
     - ``CAUSE``
     - RO
     - 0 none, 1 stack overflow, 2 illegal instruction

.. list-table:: TRAP_WARP and TRAP_PC
   :header-rows: 1

   * - Register
     - Bits
     - Meaning
   * - ``TRAP_WARP``
     - ``WARP_W``-1:0
     - warp slot of the recorded trap
   * - ``TRAP_PC``
     - 31:0
     - PC of the instruction that trapped

Protocol errors
---------------

A bit of ``ERROR`` is set when the event in the table below is detected and
stays set until software writes one to it. Writing zero leaves a bit unchanged.

.. list-table:: ERROR
   :header-rows: 1

   * - Bit
     - Field
     - Event
   * - 0
     - ``FETCH_NO_ENTRY``
     - instruction for a running warp without a fetch credit
   * - 1
     - ``FETCH_DEAD_WARP``
     - instruction for a warp not started since reset
   * - 2
     - ``RECORD_IDLE_WARP``
     - writeback record for a warp with no sub-warp outstanding
   * - 3
     - ``LAUNCH_BAD_HEADER``
     - launch header with a size or thread count out of range, or with a size
       that differs from that of its workgroup in use
   * - 4
     - ``LAUNCH_GROUP_FULL``
     - launch header for a workgroup in use whose warps have all been launched
   * - 5
     - ``LAUNCH_BEAT_ORDER``
     - launch beat of the wrong kind, or register beat with a row not below
       ``ROWS``
   * - 6
     - ``LAUNCH_INTERLEAVED``
     - launch header of another workgroup while a workgroup is partly launched

Interrupt
---------

``irq`` is high while an enabled source is pending. It is driven from a
register and follows the trap and error registers one cycle later.

.. list-table:: IRQ_ENABLE
   :header-rows: 1

   * - Bits
     - Field
     - Source
   * - 0
     - ``TRAP``
     - ``TRAP_STATUS.VALID``
   * - 1
     - ``ERROR``
     - any bit of ``ERROR``

Counters
--------

Both counters are 32 bits wide and wrap. Any write clears a counter to zero,
whatever the write data.

.. list-table::
   :header-rows: 1

   * - Register
     - Counts
   * - ``SUBWARPS``
     - sub-warps written into operand collectors, one per cycle at most
   * - ``IDLE_CYCLES``
     - cycles in which no instruction was picked while a warp was live

Simultaneous events
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting in one cycle
     - Outcome
   * - trap and a write of one to ``VALID``
     - the clear applies first, then the new trap is recorded and
       ``OVERFLOW`` is not set
   * - trap while ``VALID`` stays set, and a write of one to ``OVERFLOW``
     - ``OVERFLOW`` stays set
   * - error event and a write of one to the same ``ERROR`` bit
     - the bit stays set
   * - count event and a write to the counter
     - the counter reads zero afterwards and the event is not counted

Load-store unit registers
-------------------------

The load-store unit ``gzws_lsu`` has an APB3 slave port of its own, with
32-bit registers at word offsets in a window of 4 KB (``CSR_ADDR_W`` = 12). The
bus protocol is that of the issue stage's port: every transfer has exactly one
wait state, a read returns the register value of the first access cycle, the
data of a write response is zero, an offset that is not in the map below
completes with ``apb_pslverr`` set and read data zero and is not written, and a
write to a read-only register or field is ignored without an error. Bits not
listed read as zero. The C header ``include/gzws_lsu_regs.h`` gives the same
offsets, masks and shifts.

LSU register map
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x475A4C53
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - register map version 1.0
   * - 0x008
     - ``CONFIG0``
     - RO
     - build
     - cache sizes
   * - 0x00C
     - ``CONFIG1``
     - RO
     - build
     - slot, queue, lane and warp sizes
   * - 0x010
     - ``CONTROL``
     - WO
     - 0
     - invalidation command
   * - 0x014
     - ``STATUS``
     - RO
     - 0x4
     - busy, invalidating and drained flags
   * - 0x020
     - ``ERROR_STATUS``
     - W1C, RO
     - 0
     - error record status and cause
   * - 0x024
     - ``ERROR_ADDRESS``
     - RO
     - 0
     - line address of a recorded read error
   * - 0x030
     - ``ERROR``
     - W1C
     - 0
     - sticky error bits
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0xF
     - interrupt enable per error bit
   * - 0x040 to 0x070
     - counters
     - RW
     - 0
     - event and stall counts, see `LSU counters`_

LSU identification and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ID`` holds the ASCII characters "GZLS" and ``VERSION`` holds major version 1
in bits 31:16 and minor version 0 in bits 15:0. The configuration registers
give the parameters of the build, each in eight bits.

.. list-table:: CONFIG0
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 7:0
     - ``L1_SETS``
     - cache sets
   * - 15:8
     - ``L1_WAYS``
     - ways per set
   * - 23:16
     - ``NUM_MSHRS``
     - line reads outstanding
   * - 31:24
     - ``MSHR_TARGETS``
     - line accesses waiting on one read

.. list-table:: CONFIG1
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 7:0
     - ``NUM_SLOTS``
     - sub-warps in flight
   * - 15:8
     - ``MEM_QUEUE_DEPTH``
     - memory request queue entries
   * - 23:16
     - ``NUM_LANES``
     - lanes, words per line
   * - 31:24
     - ``NUM_WARPS``
     - resident warps of the issue stage

Invalidation and status
~~~~~~~~~~~~~~~~~~~~~~~

Writing one to ``CONTROL.INVALIDATE`` starts an invalidation of the whole
cache and sets ``STATUS.INVALIDATING`` at the end of the write's first access
cycle. While it is set the unit stops accepting sub-warps (``dispatch_ready``
is low from the second cycle of the invalidating state). In the first cycle of
that state, from its second cycle on, in which ``STATUS.BUSY`` is clear, no
MSHR is busy and the fill register is free, every line is invalidated and
``INVALIDATING`` clears at the end of the cycle. A sub-warp accepted in the
first cycle of the state is therefore waited for like any other. Queued and
unacknowledged writes do not hold the invalidation back. Writing one while
``INVALIDATING`` is set, including in the cycle in which the lines are
invalidated, is ignored, and writing zero has no effect.

.. list-table:: CONTROL
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - ``INVALIDATE``
     - WO, reads 0
     - writing one invalidates every line

.. list-table:: STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``BUSY``
     - a sub-warp has been accepted and its record has not yet been returned
   * - 1
     - ``INVALIDATING``
     - an invalidation is waiting for the unit to become idle
   * - 2
     - ``DRAINED``
     - ``BUSY`` is clear, no line read is outstanding or being served, the
       fill register is free, the request queue is empty and every write has
       been acknowledged

``STATUS`` shows the unit in the read's first access cycle. Software polls
``DRAINED`` before it tells another agent that the unit's stores have reached
memory.

LSU errors
~~~~~~~~~~

The first error after ``ERROR_STATUS.VALID`` was cleared is recorded with its
cause, and a read error also with the address of its line. An error that
arrives while ``VALID`` is set is not recorded and sets ``OVERFLOW``. When
several errors arrive in one cycle, the one with the lowest cause number is
recorded and ``OVERFLOW`` is set as well. A read response with an unknown
identifier and an acknowledge with no write outstanding in one cycle are two
errors. Writing one to ``VALID`` clears it and clears ``CAUSE`` and
``ERROR_ADDRESS`` to zero, so the next error is recorded.

.. list-table:: ERROR_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - ``VALID``
     - W1C
     - an error is recorded
   * - 1
     - ``OVERFLOW``
     - W1C
     - an error was not recorded because ``VALID`` was set or another error
       was recorded in the same cycle
   * - 6:4
     - ``CAUSE``
     - RO
     - 0 none, 1 read, 2 write, 3 protocol, 4 opcode

.. list-table:: ERROR_ADDRESS
   :header-rows: 1

   * - Bits
     - Meaning
   * - 31:0
     - byte address of the first word of the line of a recorded read error,
       zero for the other causes

Each bit of ``ERROR`` is set when its event is detected and stays set until
software writes one to it. Writing zero leaves a bit unchanged.

.. list-table:: ERROR
   :header-rows: 1

   * - Bit
     - Field
     - Cause
     - Event
   * - 0
     - ``READ``
     - 1
     - read response with ``error`` set
   * - 1
     - ``WRITE``
     - 2
     - write acknowledge with ``error`` set
   * - 2
     - ``PROTOCOL``
     - 3
     - read response whose ``mshr`` names no outstanding read, or a write
       acknowledge with no write outstanding
   * - 3
     - ``OPCODE``
     - 4
     - sub-warp with an opcode other than LW and SW, once per sub-warp

LSU interrupt
~~~~~~~~~~~~~

``irq`` is high while a bit of ``ERROR`` is set whose bit in ``IRQ_ENABLE`` is
set. It is driven from a register and follows ``ERROR`` and ``IRQ_ENABLE`` one
cycle later.

.. list-table:: IRQ_ENABLE
   :header-rows: 1

   * - Bits
     - Field
     - Source
   * - 0
     - ``READ``
     - ``ERROR.READ``
   * - 1
     - ``WRITE``
     - ``ERROR.WRITE``
   * - 2
     - ``PROTOCOL``
     - ``ERROR.PROTOCOL``
   * - 3
     - ``OPCODE``
     - ``ERROR.OPCODE``

LSU counters
~~~~~~~~~~~~

Every counter is 32 bits wide and wraps. Any write clears a counter to zero,
whatever the write data. A line access is counted when it leaves the tag stage
with one of the outcomes below, and a stall cycle when the access at the tag
stage waits for the cause named. A waiting access is counted once per cycle
under the first cause that holds in the order of the table, and once more
under its outcome when it leaves.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Counts
   * - 0x040
     - ``LOADS``
     - LW sub-warps accepted
   * - 0x044
     - ``STORES``
     - SW sub-warps accepted
   * - 0x048
     - ``ACCESSES``
     - line accesses that left the tag stage (load hit, merge or miss, store
       hit, miss or store to a line being read)
   * - 0x04C
     - ``HITS``
     - load hits and store hits
   * - 0x050
     - ``MERGES``
     - loads merged into an outstanding read of their line
   * - 0x054
     - ``MISSES``
     - loads that started a line read
   * - 0x058
     - ``STALL_INSTALL``
     - cycles waiting for the install cycle of the same line to pass
   * - 0x05C
     - ``STALL_FILL``
     - cycles of a hit waiting while the fill uses the data array
   * - 0x060
     - ``STALL_NO_INSTALL``
     - cycles of a load waiting for a line read that a later store marked
       no-install
   * - 0x064
     - ``STALL_TARGETS``
     - cycles of a load waiting for room among the targets of its line's read
   * - 0x068
     - ``STALL_MSHRS``
     - cycles of a miss waiting for a free MSHR
   * - 0x06C
     - ``STALL_WAYS``
     - cycles of a miss waiting while every way of its set is being filled
   * - 0x070
     - ``STALL_QUEUE``
     - cycles waiting for space in the memory request queue

An illegal sub-warp is counted by neither ``LOADS`` nor ``STORES``.

LSU simultaneous events
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Meeting in one cycle
     - Outcome
   * - error and a write of one to ``VALID``
     - the clear applies first, then the error is recorded and ``OVERFLOW`` is
       not set, unless several errors arrived
   * - error while ``VALID`` stays set, and a write of one to ``OVERFLOW``
     - ``OVERFLOW`` stays set
   * - error event and a write of one to the same ``ERROR`` bit
     - the bit stays set
   * - count and a write to the counter
     - the counter reads zero afterwards and the event is not counted
   * - write of one to ``CONTROL.INVALIDATE`` and the invalidation of a
       running command
     - the lines are invalidated once and ``INVALIDATING`` clears

LSU reset
~~~~~~~~~

``rst_n`` sets every register to its reset value, clears ``INVALIDATING``
and holds ``apb_pready`` low, so no transfer completes in reset. A transfer
whose access phase is in the first cycle after reset completes normally one
cycle later.
