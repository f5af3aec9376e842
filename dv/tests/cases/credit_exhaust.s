# full-mask ALU work from sixteen warps while every unit mostly refuses dispatch, so the ALU credits run out
.warps 16
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 rand
.init r4 rand
.init r5 rand
.init r6 rand
.init r7 rand
.init r8 rand
.knob dispatch_stall 90
.knob writeback_stall 30
.knob alu_latency_max 20
.max_cycles 400000

        shli    r60, r0, 4
        addi    r60, r60, 0x100000

        andn    r10, r3, r4
        add     r11, r2, r7
        sub     r12, r6, r5
        add     r13, r4, r1
        sub     r14, r7, r4
        sub     r15, r4, r1
        rotl    r16, r1, r7
        sub     r17, r4, r6
        add     r18, r7, r1
        or      r19, r1, r5
        xor     r20, r5, r4
        xor     r21, r2, r5
        and     r22, r3, r1
        or      r23, r6, r1
        sub     r24, r1, r5
        or      r25, r8, r6
        rotl    r26, r6, r4
        sltu    r27, r6, r3
        or      r28, r3, r6
        or      r29, r2, r5
        and     r30, r8, r3
        sltu    r31, r5, r8
        sub     r32, r2, r5
        rotl    r33, r3, r7
        andn    r34, r3, r4
        rotl    r35, r1, r6
        sub     r36, r6, r3
        andn    r37, r8, r5
        sltu    r38, r2, r7
        sub     r39, r5, r4
        sub     r40, r1, r6
        and     r41, r8, r3

# fold and store
        xor3    r50, r10, r11, r12
        add3    r50, r50, r13, r14
        xor3    r50, r50, r15, r16
        add     r50, r50, r17
        sw      r50, r60, 0
        xor3    r51, r18, r19, r20
        add3    r51, r51, r21, r22
        xor3    r51, r51, r23, r24
        add     r51, r51, r25
        sw      r51, r60, 4
        xor3    r52, r26, r27, r28
        add3    r52, r52, r29, r30
        xor3    r52, r52, r31, r32
        add     r52, r52, r33
        sw      r52, r60, 8
        xor3    r53, r34, r35, r36
        add3    r53, r53, r37, r38
        xor3    r53, r53, r39, r40
        add     r53, r53, r41
        sw      r53, r60, 12
        exit
