# warp 0 takes uniform not-taken branches, each leaving both of its fetch credits held
# with an empty buffer, while fifteen one-row warps stream ALU instructions
.include common/perf_warps.s
.threads 16

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        shri    r61, r0, 6
        movi    r30, 0
        movi    r31, 0
        bnei    r61, 0, stream, stream

# each branch arrives behind an add, so both credits are held until it resolves
held:   add     r31, r31, r1
        beqi    r61, 1, skip0, skip0
skip0:  xor     r31, r31, r2
        beqi    r61, 1, skip1, skip1
skip1:  sub     r31, r31, r3
        beqi    r61, 1, skip2, skip2
skip2:  rotl    r31, r31, r4
        beqi    r61, 1, skip3, skip3
skip3:  addi    r30, r30, 1
        blti    r30, 40, held, done

stream: xor     r8, r3, r6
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
        rotr    r53, r1, r6
        slt     r36, r16, r1
        shl     r32, r8, r4
        andn    r59, r19, r13
        sub     r39, r2, r4
        or      r54, r27, r14
        sltu    r37, r6, r2
        slt     r56, r20, r25
        shr     r43, r17, r24
        shr     r33, r27, r25
        addi    r30, r30, 1
        blti    r30, 24, stream, done

done:   sw      r31, r60, 0
        sw      r32, r60, 4
        sw      r43, r60, 8
        sw      r59, r60, 12
        exit
