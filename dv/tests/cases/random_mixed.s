# random code over every unit with nested divergence and loops, on warps of several sizes
.warps 8
.threads_list 64 1 16 33 64 48 7 64

.include common/random_warps.s

        lw      r6, r61, 0
        shli    r34, r5, 0x44732494
        andn    r30, r1, r4
        bgeui   r16, 0x5, else1, join1
        clz     r14, r12
        mulhu   r14, r12, r10
        mulhu   r21, r6, r16
        jmp     join1
else1:
        mad     r11, r6, r34, r11
        mad     r34, r4, r3, r4
        xori    r37, r9, 0x1bea6f23
        lw      r35, r61, 36
join1:
        rotr    r7, r4, r16
        and     r35, r4, r13
        andi    r62, r2, 3
        movi    r63, 0
loop2:
        sel     r26, r6, r8, r1
        lw      r4, r61, 56
        addi    r63, r63, 1
        bge     r62, r63, loop2, exit2
exit2:
        subi    r3, r9, 0x37
        mullo   r30, r3, r4
        choose  r11, r34, r8, r9
        andn    r11, r1, r15
        clz     r27, r8
        shri    r28, r10, 0xd3982fd9
        shl     r9, r28, r14
        shl     r6, r28, r28
        bltui   r16, 0xfd0225b4, else3, join3
        add     r25, r5, r13
        and     r2, r35, r15
        mulhu   r6, r16, r34
        jmp     join3
else3:
        mulhu   r12, r9, r3
        sne     r4, r16, r13
        bswap   r30, r10
        mulhu   r27, r9, r11
        shr     r3, r16, r28
join3:
        mad     r25, r9, r5, r27
        sub     r30, r9, r28
        mulhu   r1, r4, r8
        xor     r6, r7, r12
        add3    r6, r25, r13, r30
        mulhs   r19, r34, r30
        andn    r8, r6, r1
        bgeui   r5, 0x4b66588a, else4, join4
        lw      r19, r61, 4
        sel     r38, r11, r1, r5
        sne     r11, r7, r7
        lw      r21, r61, 28
        jmp     join4
else4:
        mulhs   r35, r25, r10
        shli    r9, r13, 0xf
        sltui   r23, r7, 0x35e6de02
        addi    r4, r11, 0x2d
join4:
        add     r21, r34, r10
        shri    r12, r12, 0x3f
        snei    r28, r27, 0xeb38bd4d
        sw      r1, r61, 8
        shr     r3, r13, r12
        sw      r3, r61, 20
        mullo   r33, r3, r14
        slti    r10, r10, -0x22
        snei    r13, r12, 0x44c0f3d2
        seqi    r35, r21, 0xb
        slt     r9, r4, r33
        lw      r17, r61, 12
        lw      r3, r61, 60
        shr     r37, r27, r27
        andn    r13, r33, r28
        mullo   r5, r6, r37
        andi    r62, r2, 3
        movi    r63, 0
loop5:
        rotr    r1, r35, r13
        mulhu   r37, r35, r2
        add3    r9, r35, r1, r12
        addi    r63, r63, 1
        bge     r62, r63, loop5, exit5
exit5:
        sub     r32, r15, r11
        sne     r3, r6, r7
        and     r8, r6, r5
        bswap   r8, r33
        slti    r35, r21, -0xc
        sub     r39, r35, r21
        shl     r28, r3, r7
        mullo   r25, r30, r8
        bgeui   r39, -0x2, else6, join6
        xor3    r16, r2, r21, r21
        lw      r7, r61, 16
        mullo   r29, r39, r9
        xori    r22, r3, 0xe91aaffa
        bswap   r7, r19
        add3    r2, r21, r39, r27
        lw      r2, r61, 4
        clz     r10, r37
        mulhs   r22, r30, r5
        jmp     join6
else6:
        xor     r34, r17, r19
        lw      r37, r61, 48
        shr     r18, r32, r11
        mulhu   r1, r19, r3
join6:
        seq     r4, r14, r28
        mullo   r6, r1, r25
        maj     r24, r39, r39, r35
        sne     r6, r25, r17
        lw      r13, r61, 24
        lw      r10, r61, 60
        mulhs   r27, r8, r21
        mulhs   r21, r4, r3
        beqi    r6, 0x5, else7, join7
        popc    r23, r4
        sw      r35, r61, 40
        mulhs   r30, r7, r35
        jmp     join7
else7:
        lw      r39, r61, 36
        sltu    r11, r25, r34
        rotl    r30, r13, r25
        mulhs   r9, r12, r39
join7:
        popc    r35, r27
        mulhs   r3, r7, r4
        rotr    r32, r37, r32
        xor     r18, r16, r17
        subi    r13, r27, 0xefe0c50c
        lw      r27, r61, 12
        brev    r12, r33
        popc    r14, r1
        subi    r27, r39, -0x13
        seq     r3, r18, r35
        add     r2, r6, r12
        bltui   r1, 0xb3136426, else8, join8
        add3    r6, r9, r2, r30
        sw      r4, r61, 12
        and     r16, r34, r3
        jmp     join8
else8:
        srai    r32, r17, -0x35
        sel     r11, r11, r17, r33
        choose  r1, r13, r8, r11
        xor3    r3, r30, r37, r39
join8:
        ori     r6, r32, 0xd7fccc18
        xor3    r20, r32, r30, r8
        shr     r21, r28, r32
        add3    r33, r15, r13, r33
        mad     r35, r4, r37, r18
        beqi    r15, -0x3, else9, join9
        mulhs   r4, r17, r11
        sne     r10, r9, r11
        bswap   r24, r11
        clz     r26, r3
        shr     r35, r15, r14
        jmp     join9
else9:
        rotri   r2, r37, 0x39eac01d
        mad     r29, r35, r25, r32
join9:
        brev    r11, r24
        sw      r35, r61, 0
        rotr    r11, r3, r4
        clz     r24, r15
        beqi    r13, -0x5, else10, join10
        sltu    r39, r8, r16
        rotr    r9, r16, r35
        seq     r20, r18, r7
        rotl    r28, r18, r13
        choose  r12, r30, r30, r32
        sub     r31, r6, r6
        add     r12, r33, r9
        seq     r37, r25, r28
        seq     r23, r14, r30
        shl     r27, r28, r15
        jmp     join10
else10:
        and     r27, r25, r2
        slt     r27, r5, r11
join10:
        ori     r6, r2, 0xa36a81cd
        srai    r8, r16, 0x7d715302
        mulhu   r13, r39, r5
        bgei    r10, 0x5a88f88e, else11, join11
        brev    r8, r2
        clz     r33, r14
        sw      r21, r61, 24
        lw      r22, r61, 16
        clz     r24, r15
        rotl    r8, r34, r9
        snei    r26, r33, 0xadc886f7
        jmp     join11
else11:
        add     r38, r4, r25
join11:
        bltui   r35, -0x4, else12, join12
        xor     r7, r17, r17
        subi    r4, r1, 0x43397937
        jmp     join12
else12:
        slt     r39, r15, r25
        popc    r3, r30
        addi    r5, r33, 0x29
join12:
        seq     r37, r10, r20
        addi    r1, r21, 0xc
        shli    r23, r2, 0xdae195
        xor3    r35, r5, r4, r5
        mulhs   r38, r17, r28
        sra     r30, r3, r4
        brev    r22, r23
        add     r29, r9, r27
        xor     r27, r12, r5
        clz     r27, r20
        mulhu   r3, r37, r28
        add     r19, r14, r18
        popc    r4, r34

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
