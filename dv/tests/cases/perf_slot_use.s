# issue-slot use with sixteen full warps, each loop of eight ALU instructions and one load whose result the next instruction reads
.include common/perf_warps.s
.init r8 rand
.knob lsu_latency_min 100
.knob lsu_latency_max 300
.knob target_slot_use 0.70

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        sw      r1, r60, 0
        movi    r30, 0
        movi    r46, 0

slot:   lw      r40, r60, 0
        add     r41, r40, r2
        xor     r42, r3, r4
        sub     r43, r5, r6
        rotl    r44, r7, r8
        add     r46, r46, r41
        addi    r30, r30, 1
        or      r45, r2, r7
        blti    r30, 24, slot, done
done:   sw      r46, r60, 4
        sw      r42, r60, 8
        sw      r45, r60, 12
        exit
