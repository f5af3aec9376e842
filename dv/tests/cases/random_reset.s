# random traffic from sixteen warps with a reset in the middle, after which the kernel runs again from the start
.warps 16
.knob reset_at 1500

.include common/random_warps.s

        sra     r46, r12, r15
        mulhu   r3, r5, r9
        or      r24, r15, r7
        sne     r42, r11, r24
        xor3    r4, r9, r5, r3
        slt     r16, r5, r2
        or      r31, r12, r46
        sw      r4, r61, 16
        bswap   r4, r13
        shr     r25, r5, r6
        shl     r35, r46, r12
        add3    r31, r24, r16, r12
        andi    r62, r7, 3
        movi    r63, 0
loop1:
        shr     r42, r3, r13
        and     r19, r42, r13
        rotr    r30, r8, r10
        sra     r40, r16, r14
        rotl    r14, r11, r5
        mulhu   r18, r14, r4
        addi    r63, r63, 1
        bge     r62, r63, loop1, exit1
exit1:
        sub     r37, r42, r25
        seq     r45, r9, r31
        xor3    r43, r35, r6, r6
        clz     r23, r2
        seq     r2, r37, r14
        sw      r37, r61, 60
        add3    r43, r31, r46, r12
        shr     r17, r24, r45
        bltui   r11, 0x0, else2, join2
        clz     r45, r31
        jmp     join2
else2:
        seqi    r36, r46, 0xaa67d17d
join2:
        shr     r7, r43, r14
        choose  r1, r2, r14, r23
        seqi    r35, r2, 0x40e0eece
        shr     r35, r10, r7
        seq     r27, r2, r17
        maj     r47, r10, r5, r7
        sra     r20, r12, r45
        maj     r16, r14, r5, r23
        shl     r7, r17, r31
        sw      r9, r61, 16
        and     r22, r23, r3
        bswap   r26, r3
        add     r24, r27, r42
        mad     r43, r45, r31, r20
        andn    r40, r23, r12
        sel     r7, r25, r23, r20
        snei    r41, r3, 0x235cc021
        andn    r29, r35, r46
        maj     r29, r8, r27, r3
        bgeui   r16, 0x7, else3, join3
        sw      r10, r61, 8
        sra     r12, r25, r31
        shr     r32, r14, r26
        bgei    r7, 0xe61cec3e, else4, join4
        lw      r34, r61, 16
        add     r22, r25, r27
        add     r8, r9, r27
        choose  r17, r11, r27, r43
        add     r21, r9, r17
        lw      r2, r61, 20
        andn    r7, r12, r45
        jmp     join4
else4:
        popc    r36, r4
        maj     r27, r4, r15, r42
join4:
        jmp     join3
else3:
        lw      r9, r61, 12
join3:
        lw      r39, r61, 28
        sub     r25, r27, r43
        lw      r37, r61, 20
        andn    r23, r23, r42
        mullo   r22, r41, r24
        sne     r21, r3, r37
        brev    r27, r9
        sra     r15, r6, r23
        bswap   r20, r43
        rotl    r12, r15, r31
        sel     r10, r17, r7, r1
        addi    r40, r9, 0x184460fa
        sw      r47, r61, 12
        sw      r13, r61, 32
        add     r23, r41, r42
        and     r8, r13, r24
        choose  r35, r37, r25, r27
        sra     r5, r11, r3
        andi    r62, r40, 3
        movi    r63, 0
loop5:
        sne     r5, r16, r23
        choose  r36, r22, r15, r25
        addi    r63, r63, 1
        bge     r62, r63, loop5, exit5
exit5:
        rotr    r34, r20, r8
        sra     r12, r29, r43
        andn    r3, r22, r1
        sra     r39, r40, r6
        sltu    r45, r47, r15
        blti    r21, 0x47f3a0d, else6, join6
        or      r44, r40, r5
        shri    r13, r13, -0x1
        shl     r25, r4, r13
        rotl    r14, r5, r14
        andi    r32, r11, -0xf
        bltui   r2, 0x11a67a72, else7, join7
        sw      r24, r61, 44
        seq     r7, r1, r43
        sw      r2, r61, 60
        choose  r35, r20, r6, r22
        jmp     join7
else7:
        brev    r16, r27
join7:
        jmp     join6
else6:
        mulhs   r5, r12, r1
        lw      r41, r61, 12
        or      r25, r4, r29
        popc    r39, r11
        shl     r17, r22, r42
join6:
        popc    r19, r4
        mulhs   r5, r43, r5
        andn    r6, r42, r11
        sel     r28, r39, r45, r12
        beqi    r2, 0xab07094c, else8, join8
        clz     r23, r35
        or      r19, r9, r8
        jmp     join8
else8:
        sne     r34, r47, r14
join8:
        bltui   r43, -0x5, else9, join9
        mulhs   r2, r45, r11
        mulhu   r45, r19, r14
        bgei    r7, 0x54e2d8ec, else10, join10
        sra     r46, r10, r6
        lw      r23, r61, 36
        popc    r21, r6
        shr     r8, r23, r9
        shl     r32, r47, r31
        jmp     join10
else10:
        sne     r19, r11, r46
join10:
        jmp     join9
else9:
        sne     r9, r46, r39
        sra     r12, r37, r1
        add     r37, r34, r6
        snei    r7, r39, 0x814af531
join9:
        slt     r3, r15, r26
        or      r26, r47, r17
        clz     r23, r13
        bnei    r28, 0x5, else11, join11
        sra     r15, r29, r10
        sel     r46, r2, r28, r21
        ori     r37, r46, 0xf1f291ab
        jmp     join11
else11:
        andn    r29, r46, r29
        mulhu   r7, r4, r39
        add3    r25, r8, r21, r9
        seq     r42, r31, r39
join11:
        seqi    r40, r28, -0x36
        sra     r2, r10, r22
        lw      r21, r61, 60
        or      r36, r5, r35
        add3    r17, r16, r15, r24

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
