# collect latency on a dependency-free two-source ALU stream with random registers and up to sixteen full warps, half of the instructions writing a register, so writebacks come on about half of the cycles
.include common/perf_warps.s
.resident_warps 16
.knob target_issue_rate 0.9
.knob check_collect_median 2
.knob check_collect_p99 6

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r30, 0

.include common/alu_spread.s

stream: shl     r35, r27, r21
        sra     -, r16, r23
        sub     r56, r15, r22
        rotl    -, r3, r5
        seq     r41, r17, r21
        andn    -, r2, r1
        rotr    r47, r15, r23
        sub     -, r10, r29
        sub     r50, r17, r12
        or      -, r1, r14
        or      r43, r25, r3
        shl     -, r11, r4
        and     r54, r4, r16
        sub     -, r13, r27
        sub     r51, r6, r23
        rotr    -, r28, r27
        sra     r40, r20, r3
        shl     -, r17, r15
        add     r48, r9, r12
        sub     -, r9, r4
        slt     r32, r18, r17
        slt     -, r13, r10
        shl     r57, r15, r4
        sra     -, r11, r18
        sltu    r53, r11, r1
        sne     -, r6, r18
        sne     r46, r16, r10
        slt     -, r23, r4
        addi    r30, r30, 1
        blti    r30, 16, stream, done
done:   sw      r32, r60, 0
        sw      r41, r60, 4
        sw      r50, r60, 8
        sw      r46, r60, 12
        exit
