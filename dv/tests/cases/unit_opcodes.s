# every MUL, SFU and LSU opcode, unlisted opcodes returning zero, and loads of preset and unwritten words
.warps 2
.threads_list 64 37
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 tid
.mem 0x80000 0x11111111 0x22222222 0x33333333 0x44444444 0x55555555 0x66666666 0x77777777 0x88888888

        shli    r60, r0, 8
        addi    r60, r60, 0x100000
        movi    r4, -3
        movi    r5, 0x7fffffff
        andi    r6, r3, 3
        shl     r7, r1, r3
        shr     r7, r7, r3

# multiply
        mullo   r10, r1, r2
        sw      r10, r60, 0
        mulhu   r10, r1, r2
        sw      r10, r60, 4
        mulhs   r10, r1, r2
        sw      r10, r60, 8
        mulhs   r10, r4, r5
        sw      r10, r60, 12
        mulhu   r10, r4, r4
        sw      r10, r60, 16
        mad     r10, r1, r2, r3
        sw      r10, r60, 20
        mad     r10, r4, r4, r5
        sw      r10, r60, 24
        raw     unit=1 op=0x09 d=10 a=1 b=2
        sw      r10, r60, 28

# special functions, the shifted operand gives zero on thread 0 and many leading zeros elsewhere
        clz     r11, r7
        sw      r11, r60, 32
        clz     r11, r6
        sw      r11, r60, 36
        popc    r11, r1
        sw      r11, r60, 40
        popc    r11, r4
        sw      r11, r60, 44
        brev    r11, r2
        sw      r11, r60, 48
        bswap   r11, r1
        sw      r11, r60, 52
        raw     unit=2 op=0x11 d=11 a=1
        sw      r11, r60, 56

# loads and stores with positive and negative offsets
        shli    r12, r6, 2
        addi    r12, r12, 0x80000
        lw      r13, r12, 0
        sw      r13, r60, 60
        lw      r13, r12, 16
        sw      r13, r60, 64
        addi    r14, r60, 200
        sw      r1, r14, -124
        lw      r15, r60, 76
        sw      r15, r60, 80
        lw      r15, r60, 240
        sw      r15, r60, 84
        addi    r16, r60, 88
        sw      r2, r16, 0
        lw      r17, r16, 0
        add     r17, r17, r15
        sw      r17, r60, 92
        raw     unit=3 op=0x07 d=18 a=60 imm=4
        sw      r18, r60, 96
        exit
