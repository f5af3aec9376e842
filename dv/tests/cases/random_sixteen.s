# random code over every unit with nested divergence and loops, on sixteen registers and warps of every width
.warps 8
.wgsize 1
.threads_list 1 16 7 20 32
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 rand
.init r4 rand
.init r5 rand
.init r6 rand
.init r7 rand
.init r8 rand
.init r9 rand
.init r10 rand
.init r11 rand

        shli    r12, r0, 7
        addi    r12, r12, 0x100000
        addi    r13, r12, 64

        lw      r6, r13, 0
        shli    r1, r5, 0x44732494
        andn    r8, r1, r4
        bgeui   r5, 0x5, else1, join1
        clz     r3, r1
        mulhu   r3, r1, r10
        mulhu   r10, r6, r5
        jmp     join1
else1:
        mad     r11, r6, r1, r11
        mad     r1, r4, r3, r4
        xori    r4, r9, 0x1bea6f23
        lw      r2, r13, 36
join1:
        rotr    r7, r4, r5
        and     r2, r4, r2
        andi    r14, r2, 3
        movi    r15, 0
loop2:
        sel     r4, r6, r8, r1
        lw      r4, r13, 56
        addi    r15, r15, 1
        bge     r14, r15, loop2, exit2
exit2:
        subi    r3, r9, 0x37
        mullo   r8, r3, r4
        choose  r11, r1, r8, r9
        andn    r11, r1, r4
        clz     r5, r8
        shri    r6, r10, 0xd3982fd9
        shl     r9, r6, r3
        shl     r6, r6, r6
        bltui   r5, 0xfd0225b4, else3, join3
        add     r3, r5, r2
        and     r2, r2, r4
        mulhu   r6, r5, r1
        jmp     join3
else3:
        mulhu   r1, r9, r3
        sne     r4, r5, r2
        bswap   r8, r10
        mulhu   r5, r9, r11
        shr     r3, r5, r6
join3:
        mad     r3, r9, r5, r5
        sub     r8, r9, r6
        mulhu   r1, r4, r8
        xor     r6, r7, r1
        add3    r6, r3, r2, r8
        mulhs   r8, r1, r8
        andn    r8, r6, r1
        bgeui   r5, 0x4b66588a, else4, join4
        lw      r8, r13, 4
        sel     r5, r11, r1, r5
        sne     r11, r7, r7
        lw      r10, r13, 28
        jmp     join4
else4:
        mulhs   r2, r3, r10
        shli    r9, r2, 0xf
        sltui   r1, r7, 0x35e6de02
        addi    r4, r11, 0x2d
join4:
        add     r10, r1, r10
        shri    r1, r1, 0x3f
        snei    r6, r5, 0xeb38bd4d
        sw      r1, r13, 8
        shr     r3, r2, r1
        sw      r3, r13, 20
        mullo   r11, r3, r3
        slti    r10, r10, -0x22
        snei    r2, r1, 0x44c0f3d2
        seqi    r2, r10, 0xb
        slt     r9, r4, r11
        lw      r6, r13, 12
        lw      r3, r13, 60
        shr     r4, r5, r5
        andn    r2, r11, r6
        mullo   r5, r6, r4
        andi    r14, r2, 3
        movi    r15, 0
loop5:
        rotr    r1, r2, r2
        mulhu   r4, r2, r2
        add3    r9, r2, r1, r1
        addi    r15, r15, 1
        bge     r14, r15, loop5, exit5
exit5:
        sub     r10, r4, r11
        sne     r3, r6, r7
        and     r8, r6, r5
        bswap   r8, r11
        slti    r2, r10, -0xc
        sub     r6, r2, r10
        shl     r6, r3, r7
        mullo   r3, r8, r8
        bgeui   r6, -0x2, else6, join6
        xor3    r5, r2, r10, r10
        lw      r7, r13, 16
        mullo   r7, r6, r9
        xori    r11, r3, 0xe91aaffa
        bswap   r7, r8
        add3    r2, r10, r6, r5
        lw      r2, r13, 4
        clz     r10, r4
        mulhs   r11, r8, r5
        jmp     join6
else6:
        xor     r1, r6, r8
        lw      r4, r13, 48
        shr     r7, r10, r11
        mulhu   r1, r8, r3
join6:
        seq     r4, r3, r6
        mullo   r6, r1, r3
        maj     r2, r6, r6, r2
        sne     r6, r3, r6
        lw      r2, r13, 24
        lw      r10, r13, 60
        mulhs   r5, r8, r10
        mulhs   r10, r4, r3
        beqi    r6, 0x5, else7, join7
        popc    r1, r4
        sw      r2, r13, 40
        mulhs   r8, r7, r2
        jmp     join7
else7:
        lw      r6, r13, 36
        sltu    r11, r3, r1
        rotl    r8, r2, r3
        mulhs   r9, r1, r6
join7:
        popc    r2, r5
        mulhs   r3, r7, r4
        rotr    r10, r4, r10
        xor     r7, r5, r6
        subi    r2, r5, 0xefe0c50c
        lw      r5, r13, 12
        brev    r1, r11
        popc    r3, r1
        subi    r5, r6, -0x13
        seq     r3, r7, r2
        add     r2, r6, r1
        bltui   r1, 0xb3136426, else8, join8
        add3    r6, r9, r2, r8
        sw      r4, r13, 12
        and     r5, r1, r3
        jmp     join8
else8:
        srai    r10, r6, -0x35
        sel     r11, r11, r6, r11
        choose  r1, r2, r8, r11
        xor3    r3, r8, r4, r6
join8:
        ori     r6, r10, 0xd7fccc18
        xor3    r9, r10, r8, r8
        shr     r10, r6, r10
        add3    r11, r4, r2, r11
        mad     r2, r4, r4, r7
        beqi    r4, -0x3, else9, join9
        mulhs   r4, r6, r11
        sne     r10, r9, r11
        bswap   r2, r11
        clz     r4, r3
        shr     r2, r4, r3
        jmp     join9
else9:
        rotri   r2, r4, 0x39eac01d
        mad     r7, r2, r3, r10
join9:
        brev    r11, r2
        sw      r2, r13, 0
        rotr    r11, r3, r4
        clz     r2, r4
        beqi    r2, -0x5, else10, join10
        sltu    r6, r8, r5
        rotr    r9, r5, r2
        seq     r9, r7, r7
        rotl    r6, r7, r2
        choose  r1, r8, r8, r10
        sub     r9, r6, r6
        add     r1, r11, r9
        seq     r4, r3, r6
        seq     r1, r3, r8
        shl     r5, r6, r4
        jmp     join10
else10:
        and     r5, r3, r2
        slt     r5, r5, r11
join10:
        ori     r6, r2, 0xa36a81cd
        srai    r8, r5, 0x7d715302
        mulhu   r2, r6, r5
        bgei    r10, 0x5a88f88e, else11, join11
        brev    r8, r2
        clz     r11, r3
        sw      r10, r13, 24
        lw      r11, r13, 16
        clz     r2, r4
        rotl    r8, r1, r9
        snei    r4, r11, 0xadc886f7
        jmp     join11
else11:
        add     r5, r4, r3
join11:
        bltui   r2, -0x4, else12, join12
        xor     r7, r6, r6
        subi    r4, r1, 0x43397937
        jmp     join12
else12:
        slt     r6, r4, r3
        popc    r3, r8
        addi    r5, r11, 0x29
join12:
        seq     r4, r10, r9
        addi    r1, r10, 0xc
        shli    r1, r2, 0xdae195
        xor3    r2, r5, r4, r5
        mulhs   r5, r6, r6
        sra     r8, r3, r4
        brev    r11, r1
        add     r7, r9, r5
        xor     r5, r1, r5
        clz     r5, r9
        mulhu   r3, r4, r6
        add     r8, r3, r7
        popc    r4, r1

# results
        sw      r1, r12, 0
        sw      r2, r12, 4
        sw      r3, r12, 8
        sw      r4, r12, 12
        sw      r5, r12, 16
        sw      r6, r12, 20
        sw      r7, r12, 24
        sw      r8, r12, 28
        sw      r9, r12, 32
        sw      r10, r12, 36
        sw      r11, r12, 40
        sw      r1, r12, 44
        sw      r2, r12, 48
        sw      r3, r12, 52
        sw      r4, r12, 56
        sw      r5, r12, 60
        exit
