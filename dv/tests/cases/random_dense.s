# dense random two-source traffic from sixteen warps, so reads and writebacks meet on one bank
.warps 16
.knob writeback_stall 10
.knob dispatch_stall 5
.knob alu_latency_max 3

.include common/random_warps.s

        or      r38, r6, r16
        subi    r12, r15, 0xd
        slt     r45, r2, r13
        lw      r42, r61, 20
        andn    r13, r8, r1
        rotl    r13, r8, r10
        sub     r43, r15, r9
        andn    r36, r3, r9
        sub     r2, r42, r4
        shr     r19, r3, r1
        sra     r4, r13, r13
        xor3    r18, r3, r10, r11
        seq     r27, r4, r5
        seq     r30, r16, r6
        sltu    r13, r45, r5
        sub     r25, r13, r14
        xor     r38, r1, r7
        andi    r62, r27, 3
        movi    r63, 0
loop1:
        or      r10, r15, r9
        shl     r40, r10, r13
        or      r6, r25, r30
        shl     r39, r12, r27
        sra     r38, r25, r5
        mulhu   r12, r8, r27
        addi    r63, r63, 1
        bge     r62, r63, loop1, exit1
exit1:
        rotl    r41, r7, r36
        sw      r4, r61, 8
        bltui   r9, 0x4, else2, join2
        sra     r39, r10, r18
        sub     r47, r5, r8
        sne     r42, r27, r27
        xor3    r5, r14, r15, r8
        xor     r12, r12, r18
        andn    r9, r15, r11
        rotli   r45, r25, -0x1d
        jmp     join2
else2:
        sltu    r23, r10, r2
join2:
        bgeui   r3, 0x1, else3, join3
        sub     r5, r15, r19
        andn    r3, r41, r41
        xor3    r22, r3, r36, r16
        jmp     join3
else3:
        lw      r2, r61, 60
        shri    r25, r25, -0x3d
        sub     r41, r9, r14
        choose  r25, r15, r15, r15
join3:
        add     r33, r10, r27
        beqi    r8, 0x1ce606fd, else4, join4
        maj     r43, r9, r1, r12
        rotr    r44, r7, r18
        slt     r22, r15, r16
        bswap   r21, r33
        popc    r25, r25
        popc    r14, r5
        add3    r18, r4, r15, r16
        mulhu   r25, r33, r11
        maj     r40, r11, r3, r43
        bltui   r2, 0x47f439f3, else5, join5
        seq     r42, r25, r1
        srai    r26, r7, 0xc4eb26e0
        seq     r10, r2, r30
        slt     r7, r19, r30
        subi    r24, r33, 0x33080a1d
        bgei    r19, 0x2dd96b62, else6, join6
        rotl    r23, r36, r18
        shr     r11, r45, r42
        jmp     join6
else6:
        shr     r47, r5, r15
        andn    r41, r1, r13
join6:
        or      r42, r4, r38
        mullo   r42, r7, r8
        brev    r6, r19
        jmp     join5
else5:
        sne     r46, r1, r12
        sra     r3, r11, r19
        sra     r18, r1, r7
join5:
        jmp     join4
else4:
        and     r3, r19, r11
join4:
        andn    r34, r38, r18
        mulhu   r45, r25, r34
        bnei    r15, 0x4a488f58, else7, join7
        rotli   r34, r42, 0x4fcb694e
        sw      r5, r61, 24
        lw      r34, r61, 32
        sub     r35, r18, r1
        rotli   r2, r2, 0x26
        andi    r62, r19, 3
        movi    r63, 0
loop8:
        xor     r26, r8, r16
        shr     r22, r45, r42
        brev    r31, r4
        add     r40, r9, r5
        sel     r2, r7, r5, r8
        addi    r63, r63, 1
        bge     r62, r63, loop8, exit8
exit8:
        blti    r11, 0x3e955df7, else9, join9
        sltu    r32, r25, r4
        mullo   r40, r34, r18
        mulhu   r2, r42, r18
        ori     r35, r43, -0x9
        mullo   r40, r8, r36
        jmp     join9
else9:
        brev    r21, r45
        popc    r14, r45
        and     r16, r36, r3
join9:
        jmp     join7
else7:
        sne     r28, r14, r19
        add3    r9, r13, r30, r33
        add3    r7, r25, r33, r12
join7:
        slt     r33, r38, r11
        sne     r44, r7, r41
        add     r7, r2, r38
        sub     r12, r7, r6
        mullo   r19, r25, r2
        sra     r44, r3, r38
        sra     r26, r14, r18
        slti    r1, r33, -0x36
        shl     r30, r34, r12
        rotli   r7, r38, -0x3d
        mulhs   r46, r45, r13
        seq     r22, r18, r19
        bswap   r11, r9
        maj     r12, r14, r12, r5
        maj     r20, r7, r1, r30
        sw      r22, r61, 4
        sub     r35, r33, r45
        lw      r42, r61, 24
        sel     r37, r8, r7, r16
        rotl    r26, r4, r13
        xor     r17, r26, r46
        lw      r37, r61, 12
        mulhs   r5, r3, r30
        bswap   r11, r38
        sw      r41, r61, 4
        rotl    r24, r19, r38
        xori    r36, r19, -0x3a
        and     r41, r33, r27
        sltu    r21, r30, r4
        shr     r15, r36, r17
        lw      r16, r61, 4
        bswap   r47, r10
        addi    r8, r47, 0x2a
        shl     r4, r41, r10
        bgei    r9, 0x749f265f, else10, join10
        slt     r38, r30, r25
        add3    r34, r19, r9, r16
        andn    r33, r20, r38
        xori    r23, r18, 0xa212e20c
        add3    r13, r38, r13, r3
        jmp     join10
else10:
        add     r28, r47, r3
join10:
        bltui   r18, -0x6, else11, join11
        shl     r41, r36, r36
        shl     r22, r37, r9
        jmp     join11
else11:
        mulhs   r29, r14, r34
join11:
        shl     r10, r10, r46
        seq     r36, r12, r33
        subi    r38, r35, 0x12
        mullo   r30, r5, r20
        rotr    r43, r6, r20
        shl     r45, r19, r10
        sltu    r43, r21, r25
        choose  r37, r18, r34, r41
        mullo   r20, r27, r41
        sne     r24, r25, r2
        sltu    r13, r44, r25
        add3    r35, r45, r44, r12
        andn    r30, r19, r2
        rotl    r4, r11, r44
        subi    r28, r45, 0xe
        sel     r21, r2, r47, r10
        shr     r42, r16, r15
        shl     r34, r34, r27
        srai    r32, r41, -0x2e
        shl     r43, r1, r26
        mulhs   r30, r2, r37
        mullo   r27, r16, r11
        ori     r21, r26, 0x877138f0
        sra     r4, r20, r8
        seq     r10, r12, r4
        choose  r2, r34, r3, r21
        bnei    r24, -0x1, else12, join12
        choose  r39, r15, r32, r12
        popc    r26, r20
        srai    r36, r17, 0xe32de445
        clz     r22, r34
        mad     r26, r9, r26, r37
        jmp     join12
else12:
        add3    r4, r1, r34, r25
        sltu    r16, r28, r44
        mad     r27, r21, r10, r17
join12:
        xori    r40, r37, -0x33
        sne     r10, r9, r6
        bswap   r45, r6
        shr     r13, r13, r6
        add3    r29, r3, r38, r28
        sne     r11, r20, r21
        slt     r30, r5, r25
        bnei    r7, 0xad051296, else13, join13
        maj     r8, r1, r26, r33
        sub     r37, r32, r1
        mad     r47, r43, r10, r19
        sltui   r35, r20, 0xc142920a
        jmp     join13
else13:
        shr     r13, r8, r22
join13:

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
