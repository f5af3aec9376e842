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
     - instruction for a running warp with both buffer entries full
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
