# threads 0, 1 and 16 write r8 in two sub-warps whose last writes can land in one cycle (DR20), among warps that keep the writeback ports busy; later launches reuse the slots and write r8 first
.warps 24
.wgsize 1
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 tid
.init r7 warp
.init r9 rand
.init r20 rand
.init r21 rand
.init r22 rand
.init r23 rand
.knob alu_latency_min 1
.knob alu_latency_max 3
.knob mul_latency_min 20
.knob mul_latency_max 40
.knob writeback_stall 5
.knob dispatch_stall 5
.max_cycles 400000

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        mov     r8, r1
        movi    r5, 0
        andi    r4, r7, 1
        beqi    r4, 1, traffic, traffic

# keep threads 0, 1 and 16, so lane 0 holds two threads and k = 2 in both builds
        seqi    r4, r3, 0
        seqi    r6, r3, 1
        or      r4, r4, r6
        seqi    r6, r3, 16
        or      r4, r4, r6
        beqi    r4, 0, rest, rest
three:  add     r8, r8, r9
        add     r12, r8, r1
        xor     r13, r8, r2
        mullo   r14, r8, r2
        mad     r8, r14, r2, r12
        sub     r15, r8, r13
        add     r9, r15, r8
        addi    r5, r5, 1
        blti    r5, 16, three, stored
stored: sw      r8, r60, 0
        sw      r9, r60, 4
rest:   exit

# full warps writing on every cycle they can
traffic:
        add     r24, r20, r21
        xor     r25, r22, r23
        sub     r26, r21, r22
        rotl    r27, r23, r20
        add     r28, r24, r21
        xor     r29, r25, r20
        add     r30, r26, r22
        or      r31, r27, r23
        add     r20, r28, r29
        xor     r21, r30, r31
        addi    r5, r5, 1
        blti    r5, 14, traffic, wrote
wrote:  sw      r20, r60, 8
        sw      r21, r60, 12
        exit
