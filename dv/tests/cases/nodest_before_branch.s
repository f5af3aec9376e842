# destination-less ALU instructions, comparisons among them, issued right before a divergent branch of the same warp
.warps 4
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 tid
.knob alu_latency_min 1
.knob alu_latency_max 30
.knob writeback_stall 40

        shli    r60, r0, 6
        addi    r60, r60, 0x100000
        movi    r5, 0
        movi    r10, 0

round:  andi    r6, r1, 63
        seq     -, r3, r3
        sltu    -, r3, r6
        sub     -, r1, r2
        movi    -, -1
        slt     -, r2, r1
        blt     r3, r6, yes, merge
        addi    r10, r10, 1
        jmp     merge
yes:    addi    r10, r10, 0x100
merge:  seq     -, r3, r3
        sne     -, r3, r6
        bgeu    r3, r6, high, high
        addi    r10, r10, 0x10000
high:   rotli   r1, r1, 7
        addi    r5, r5, 1
        blti    r5, 12, round, tail
tail:   sw      r10, r60, 0
        exit
