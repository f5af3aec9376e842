# random code with divergence under long and uneven unit latencies and frequent stalls
.warps 6
.knob mul_latency_max 40
.knob sfu_latency_max 60
.knob lsu_latency_max 90
.knob dispatch_stall 40
.knob writeback_stall 40
.knob fetch_latency_max 9

.include common/random_warps.s

        lw      r33, r61, 4
        lw      r30, r61, 36
        subi    r4, r14, 0x8b2de38c
        lw      r28, r61, 44
        choose  r3, r7, r28, r14
        slt     r1, r28, r12
        bltui   r8, 0x3, else1, join1
        sltu    r2, r1, r7
        mulhs   r20, r10, r2
        sra     r14, r5, r7
        sra     r4, r15, r4
        xor3    r1, r8, r3, r15
        jmp     join1
else1:
        andi    r7, r3, -0x18
        bswap   r19, r1
        xor3    r35, r5, r7, r4
join1:
        sel     r35, r12, r9, r3
        add3    r4, r6, r13, r15
        sub     r13, r10, r2
        sltu    r16, r15, r33
        clz     r18, r30
        mulhu   r13, r35, r1
        sw      r15, r61, 0
        andi    r62, r33, 3
        movi    r63, 0
loop2:
        lw      r24, r61, 12
        srai    r5, r33, -0x16
        add     r21, r16, r5
        lw      r21, r61, 56
        addi    r63, r63, 1
        bge     r62, r63, loop2, exit2
exit2:
        bgeui   r6, 0x3, else3, join3
        shl     r15, r3, r6
        sw      r4, r61, 32
        lw      r11, r61, 40
        mullo   r5, r13, r8
        jmp     join3
else3:
        mulhu   r4, r9, r6
        clz     r38, r15
        clz     r14, r5
        sra     r30, r12, r8
        popc    r8, r30
join3:
        shl     r31, r6, r5
        clz     r6, r18
        mullo   r3, r30, r9
        mullo   r17, r8, r16
        bswap   r23, r16
        mulhs   r39, r3, r23
        popc    r33, r11
        slti    r23, r35, 0x87c9898e
        shr     r32, r30, r13
        sltui   r16, r8, 0xa7d00a21
        mulhu   r10, r17, r33
        bnei    r4, 0x1, else4, join4
        or      r18, r2, r28
        mulhs   r10, r3, r13
        andi    r62, r11, 3
        movi    r63, 0
loop5:
        andn    r30, r12, r28
        mullo   r17, r39, r18
        brev    r27, r33
        lw      r23, r61, 8
        rotl    r26, r17, r16
        addi    r63, r63, 1
        bge     r62, r63, loop5, exit5
exit5:
        jmp     join4
else4:
        slt     r38, r1, r6
        sel     r12, r8, r7, r16
        add3    r19, r15, r16, r6
        sra     r11, r31, r17
        and     r20, r4, r33
join4:
        choose  r32, r31, r39, r5
        subi    r12, r8, -0x3
        seq     r22, r23, r4
        shl     r15, r11, r23
        andi    r21, r17, -0x16
        bgeui   r2, 0x1, else6, join6
        choose  r3, r12, r33, r10
        xor3    r30, r14, r17, r31
        sltu    r23, r31, r15
        srai    r16, r15, 0x741e4dec
        andi    r62, r4, 3
        movi    r63, 0
loop7:
        lw      r33, r61, 36
        seq     r21, r13, r31
        addi    r63, r63, 1
        bge     r62, r63, loop7, exit7
exit7:
        jmp     join6
else6:
        andi    r1, r35, 0x20
        ori     r27, r28, 0x22
        andi    r5, r14, 0xa
join6:
        maj     r21, r33, r31, r21
        seqi    r9, r35, -0x23
        add3    r37, r6, r23, r32
        slti    r36, r32, 0x360acf9c
        maj     r11, r14, r11, r8
        andi    r62, r22, 3
        movi    r63, 0
loop8:
        and     r24, r36, r9
        mulhu   r24, r11, r10
        mulhs   r29, r7, r15
        sne     r4, r11, r14
        addi    r63, r63, 1
        bge     r62, r63, loop8, exit8
exit8:
        andi    r62, r36, 3
        movi    r63, 0
loop9:
        and     r19, r30, r32
        srai    r7, r17, -0xe
        mullo   r13, r33, r9
        seqi    r33, r16, -0x1d
        mad     r38, r16, r3, r13
        xor3    r25, r28, r9, r10
        addi    r63, r63, 1
        bge     r62, r63, loop9, exit9
exit9:
        brev    r3, r17
        srai    r9, r28, 0x6047f38f
        sw      r11, r61, 52
        mad     r7, r37, r11, r28
        addi    r5, r4, 0xc3d3ba07
        add     r29, r36, r21
        lw      r16, r61, 8
        andi    r8, r14, 0x2d
        sne     r18, r29, r14
        sw      r6, r61, 12
        sra     r35, r5, r8
        xor3    r1, r36, r14, r3
        lw      r12, r61, 52
        mullo   r9, r7, r30
        sw      r5, r61, 24
        sw      r39, r61, 60
        shli    r27, r6, -0xf
        subi    r15, r39, 0x6ba7e249
        add3    r11, r30, r2, r7
        add     r27, r12, r16
        sub     r37, r21, r12
        lw      r8, r61, 8
        sltu    r14, r33, r16
        srai    r18, r39, 0x8c8cfcf5
        blti    r31, -0x2, else10, join10
        mulhs   r12, r22, r17
        seqi    r19, r2, 0xa680747c
        srai    r21, r12, 0xe
        sltu    r16, r31, r4
        jmp     join10
else10:
        sltu    r34, r3, r27
join10:
        shl     r28, r1, r21
        andn    r27, r4, r11
        sw      r27, r61, 52
        subi    r31, r28, 0x27
        or      r3, r33, r39
        maj     r11, r4, r6, r31
        and     r19, r22, r22
        mulhs   r20, r33, r33
        sne     r15, r8, r8
        and     r22, r18, r5
        sw      r33, r61, 32
        snei    r30, r35, 0x49db8ca8
        xor     r14, r6, r6
        maj     r31, r18, r17, r18

# results
        sw      r1, r60, 0
        sw      r2, r60, 4
        sw      r3, r60, 8
        sw      r4, r60, 12
        sw      r5, r60, 16
        sw      r6, r60, 20
        sw      r7, r60, 24
        sw      r8, r60, 28
        sw      r9, r60, 32
        sw      r10, r60, 36
        sw      r11, r60, 40
        sw      r12, r60, 44
        sw      r13, r60, 48
        sw      r14, r60, 52
        sw      r15, r60, 56
        sw      r16, r60, 60
        exit
