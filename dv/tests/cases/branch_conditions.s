# every branch opcode as a divergent if-then, each thread recording which bodies it ran
.warps 2
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 tid
.knob alu_latency_max 12

        shli    r60, r0, 6
        addi    r60, r60, 0x100000
        andi    r4, r3, 7
        shri    r5, r3, 3
        movi    r6, -4
        subi    r7, r3, 32
        movi    r10, 0

        beq     r4, r5, skip0, skip0
        ori     r10, r10, 0x1
skip0:  bne     r4, r5, skip1, skip1
        ori     r10, r10, 0x2
skip1:  blt     r1, r2, skip2, skip2
        ori     r10, r10, 0x4
skip2:  bge     r7, r6, skip3, skip3
        ori     r10, r10, 0x8
skip3:  bltu    r1, r2, skip4, skip4
        ori     r10, r10, 0x10
skip4:  bgeu    r7, r6, skip5, skip5
        ori     r10, r10, 0x20
skip5:  beqi    r4, 3, skip6, skip6
        ori     r10, r10, 0x40
skip6:  bnei    r5, 2, skip7, skip7
        ori     r10, r10, 0x80
skip7:  blti    r7, -9, skip8, skip8
        ori     r10, r10, 0x100
skip8:  bgei    r1, 0, skip9, skip9
        ori     r10, r10, 0x200
skip9:  bltui   r1, 0xa0000000, skip10, skip10
        ori     r10, r10, 0x400
skip10: bgeui   r7, 0xfffffff8, skip11, skip11
        ori     r10, r10, 0x800
skip11: sw      r10, r60, 0

# the same conditions on the taken side, with an else body on the fall-through
        movi    r11, 0
        bge     r1, r2, taken0, join0
        addi    r11, r11, 3
        jmp     join0
taken0: addi    r11, r11, 5
join0:  bltu    r7, r6, taken1, join1
        shli    r11, r11, 1
        jmp     join1
taken1: shli    r11, r11, 2
join1:  sw      r11, r60, 4
        exit
