# every ALU opcode, register and immediate forms, on random, negative and out-of-range shift operands
.warps 2
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 tid

        shli    r60, r0, 8
        addi    r60, r60, 0x100000
        movi    r4, 0x80000000
        movi    r5, -7
        addi    r6, r3, 29
        andi    r7, r3, 1
        shri    r8, r3, 1

# register forms
        add     r10, r1, r2
        sw      r10, r60, 0
        sub     r10, r1, r2
        sw      r10, r60, 4
        and     r10, r1, r2
        sw      r10, r60, 8
        or      r10, r1, r2
        sw      r10, r60, 12
        xor     r10, r1, r2
        sw      r10, r60, 16
        not     r10, r1
        sw      r10, r60, 20
        shl     r10, r1, r6
        sw      r10, r60, 24
        shr     r10, r4, r6
        sw      r10, r60, 28
        sra     r10, r4, r6
        sw      r10, r60, 32
        rotl    r10, r1, r6
        sw      r10, r60, 36
        rotr    r10, r1, r6
        sw      r10, r60, 40

# immediate forms
        addi    r11, r1, -1
        sw      r11, r60, 44
        subi    r11, r2, 0x7fffffff
        sw      r11, r60, 48
        andi    r11, r1, 0xff00ff00
        sw      r11, r60, 52
        ori     r11, r2, 0x0f
        sw      r11, r60, 56
        xori    r11, r1, -1
        sw      r11, r60, 60
        shli    r11, r1, 35
        sw      r11, r60, 64
        shri    r11, r5, 4
        sw      r11, r60, 68
        srai    r11, r5, 1
        sw      r11, r60, 72
        rotli   r11, r2, 31
        sw      r11, r60, 76
        rotri   r11, r2, 12
        sw      r11, r60, 80
        raw     unit=0 op=0x15 d=11 a=1 imm=3
        sw      r11, r60, 84

# comparisons
        seq     r12, r7, r8
        sw      r12, r60, 88
        sne     r12, r7, r8
        sw      r12, r60, 92
        slt     r12, r5, r3
        sw      r12, r60, 96
        sltu    r12, r5, r3
        sw      r12, r60, 100
        slt     r12, r1, r2
        sw      r12, r60, 104
        sltu    r12, r1, r2
        sw      r12, r60, 108
        seqi    r12, r3, 5
        sw      r12, r60, 112
        snei    r12, r3, 5
        sw      r12, r60, 116
        slti    r12, r1, -100
        sw      r12, r60, 120
        sltui   r12, r1, 0x40000000
        sw      r12, r60, 124

# three-source and move forms
        sel     r13, r1, r2, r7
        sw      r13, r60, 128
        add3    r13, r1, r2, r5
        sw      r13, r60, 132
        xor3    r13, r1, r2, r6
        sw      r13, r60, 136
        andn    r13, r1, r2
        sw      r13, r60, 140
        maj     r13, r1, r2, r6
        sw      r13, r60, 144
        choose  r13, r1, r2, r5
        sw      r13, r60, 148
        movi    r13, 0xdeadbeef
        sw      r13, r60, 152
        mov     r13, r2
        sw      r13, r60, 156
        tid     r13
        sw      r13, r60, 160
        raw     unit=0 op=0x7f d=13 a=1 b=2
        sw      r13, r60, 164
        exit
