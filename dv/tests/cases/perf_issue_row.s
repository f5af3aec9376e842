# issue rate on a dependency-free two-source ALU stream with random registers, up to sixteen one-row warps and always-ready units
.include common/perf_warps.s
.resident_warps 16
.threads 16
.knob target_issue_rate 0.9
.knob check_collect_p99 6

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r30, 0

# spread the random values over the source registers
        xor     r8, r3, r6
        rotl    r9, r6, r7
        sub     r10, r7, r2
        sub     r11, r2, r3
        rotl    r12, r1, r4
        xor     r13, r6, r1
        sub     r14, r2, r7
        sub     r15, r4, r1
        add     r16, r4, r3
        add     r17, r6, r2
        rotl    r18, r1, r2
        xor     r19, r7, r3
        xor     r20, r1, r6
        rotl    r21, r5, r7
        xor     r22, r7, r2
        rotl    r23, r1, r7
        xor     r24, r2, r5
        xor     r25, r6, r4
        add     r26, r2, r3
        rotl    r27, r6, r5
        rotl    r28, r2, r1
        rotl    r29, r4, r1

stream: rotr    r53, r1, r6
        slt     r36, r16, r1
        shl     r32, r8, r4
        andn    r59, r19, r13
        sub     r39, r2, r4
        xor     r55, r29, r23
        or      r54, r27, r14
        sltu    r37, r6, r2
        slt     r56, r20, r25
        shr     r43, r17, r24
        shr     r33, r27, r25
        seq     r38, r6, r9
        sne     r34, r5, r13
        rotr    r35, r10, r25
        shr     r46, r17, r22
        andn    r49, r15, r11
        andn    r44, r8, r2
        xor     r40, r20, r15
        add     r57, r20, r13
        rotl    r42, r3, r22
        sne     r47, r8, r26
        rotr    r48, r11, r25
        or      r50, r6, r17
        sub     r41, r26, r21
        sub     r58, r23, r11
        xor     r51, r14, r3
        sne     r52, r1, r23
        shl     r45, r6, r22
        addi    r30, r30, 1
        blti    r30, 48, stream, done
done:   sw      r32, r60, 0
        sw      r41, r60, 4
        sw      r50, r60, 8
        sw      r59, r60, 12
        exit
