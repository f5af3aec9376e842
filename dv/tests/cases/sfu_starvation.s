# fifteen one-row warps keep the SFU busy at one sub-warp per four cycles while one full warp needs SFU credits too
.warps 16
.threads_list 16 16 16 16 16 16 16 64 16 16 16 16 16 16 16 16
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 rand
.init r4 rand
.init r5 rand
.init r6 rand
.init r7 rand
.init r8 rand
.knob sfu_interval 4
.knob dispatch_stall 0
.knob sfu_latency_max 8

        shli    r60, r0, 5
        addi    r60, r60, 0x100000
        movi    r5, 0

loop:   popc    r10, r1
        clz     r11, r2
        brev    r12, r3
        bswap   r13, r4
        popc    r14, r5
        clz     r15, r6
        brev    r16, r7
        bswap   r17, r8
        xor3    r1, r1, r12, r13
        rotli   r2, r2, 5
        add     r3, r3, r11
        addi    r5, r5, 1
        blti    r5, 6, loop, done
done:   sw      r1, r60, 0
        sw      r2, r60, 4
        sw      r3, r60, 8
        sw      r14, r60, 12
        sw      r15, r60, 16
        sw      r16, r60, 20
        sw      r17, r60, 24
        exit
