# issue rate on a dependency-free two-source ALU stream with random registers and sixteen quarter-full warps, each keeping one thread per lane column in a row drawn by a hash of warp and lane
.warps 16
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 rand
.init r4 rand
.init r5 rand
.init r6 rand
.init r7 rand
.init r61 lane
.init r62 row
.init r63 warp
.knob dispatch_stall 0
.knob writeback_stall 0
.knob target_issue_rate 0.9
.knob check_collect_p99 6

# keep the thread whose row matches its column's hash, so every column keeps one
        shli    r31, r63, 4
        add     r31, r31, r61
        movi    r59, 0x9e3779b9
        mullo   r31, r31, r59
        shri    r31, r31, 30
        beq     r31, r62, keep, keep
        exit

keep:
        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r30, 0

# spread the random values over the source registers
        rotl    r8, r2, r4
        xor     r9, r4, r1
        sub     r10, r1, r4
        sub     r11, r6, r5
        xor     r12, r7, r4
        rotl    r13, r4, r1
        add     r14, r1, r7
        rotl    r15, r2, r7
        xor     r16, r7, r2
        xor     r17, r7, r6
        rotl    r18, r6, r4
        rotl    r19, r4, r1
        add     r20, r4, r3
        xor     r21, r5, r1
        add     r22, r1, r2
        xor     r23, r7, r1
        rotl    r24, r3, r4
        xor     r25, r3, r1
        add     r26, r6, r2
        rotl    r27, r1, r6
        rotl    r28, r2, r3
        add     r29, r1, r3

stream: shl     r35, r27, r21
        sra     r34, r16, r23
        sub     r56, r15, r22
        rotl    r52, r3, r5
        seq     r41, r17, r21
        andn    r55, r2, r1
        rotr    r47, r15, r23
        sub     r36, r10, r29
        sub     r50, r17, r12
        or      r49, r1, r14
        or      r43, r25, r3
        shl     r38, r11, r4
        and     r54, r4, r16
        sub     r33, r13, r27
        sub     r51, r6, r23
        rotr    r42, r28, r27
        sra     r40, r20, r3
        shl     r39, r17, r15
        add     r48, r9, r12
        sub     r45, r9, r4
        slt     r32, r18, r17
        slt     r37, r13, r10
        shl     r57, r15, r4
        sra     r58, r11, r18
        sltu    r53, r11, r1
        sne     r44, r6, r18
        sne     r46, r16, r10
        slt     r59, r23, r4
        addi    r30, r30, 1
        blti    r30, 32, stream, done
done:   sw      r32, r60, 0
        sw      r41, r60, 4
        sw      r50, r60, 8
        sw      r59, r60, 12
        exit
