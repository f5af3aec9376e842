# reads and writebacks on the same banks: half the warps read three sources with no dependence while the other half keep every writeback port busy
.warps 16
.init r0 gtid
.init r7 warp
.init r10 rand
.init r11 rand
.init r12 rand
.init r13 rand
.init r14 rand
.init r15 rand
.init r16 rand
.init r17 rand
.knob alu_latency_min 1
.knob alu_latency_max 2
.knob mul_latency_min 1
.knob mul_latency_max 4
.knob sfu_latency_min 1
.knob sfu_latency_max 4
.knob writeback_stall 0
.knob dispatch_stall 0
.max_cycles 400000

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r5, 0
        andi    r4, r7, 1
        beqi    r4, 1, writers, writers

# reads of every register pair and triple, results in registers nobody reads before the end
readers:
        add3    r20, r10, r11, r12
        xor3    r21, r13, r14, r15
        maj     r22, r16, r17, r10
        add3    r23, r11, r13, r15
        choose  r24, r12, r14, r16
        xor3    r25, r17, r11, r12
        add3    r26, r13, r16, r10
        sel     r27, r14, r15, r17
        addi    r5, r5, 1
        blti    r5, 16, readers, read
read:   xor3    r28, r20, r21, r22
        add3    r28, r28, r23, r24
        xor3    r28, r28, r25, r26
        add     r28, r28, r27
        sw      r28, r60, 0
        exit

# one-source writes on three units, into the banks the readers use
writers:
        addi    r30, r10, 1
        mullo   r31, r11, r11
        popc    r32, r12
        xori    r33, r13, 0x55
        mulhu   r34, r14, r15
        clz     r35, r16
        rotli   r36, r17, 3
        brev    r37, r10
        addi    r10, r10, 3
        addi    r5, r5, 1
        blti    r5, 16, writers, wrote
wrote:  xor3    r38, r30, r31, r32
        add3    r38, r38, r33, r34
        xor3    r38, r38, r35, r36
        add     r38, r38, r37
        sw      r38, r60, 4
        exit
