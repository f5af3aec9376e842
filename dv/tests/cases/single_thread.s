# sub-warps with exactly one active thread: one-thread launches, and full warps narrowed to thread 37 (lane 5 of row 2)
.warps 8
.threads_list 1 64 64 64 1 64 64 64
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 tid
.init r7 warp
.knob mul_latency_max 12
.knob sfu_latency_max 12
.knob lsu_latency_max 12

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r5, 0
        mullo   r10, r1, r2
        xor     r11, r1, r3

# the one-thread launches keep thread 0, the others keep thread 37
        andi    r4, r7, 3
        seqi    r4, r4, 0
        seqi    r6, r3, 37
        or      r4, r4, r6
        beqi    r4, 0, joined, joined
one:    add     r12, r10, r11
        mullo   r13, r12, r1
        popc    r14, r13
        add3    r10, r12, r13, r14
        sw      r10, r60, 0
        lw      r15, r60, 0
        xor     r11, r15, r14
        addi    r5, r5, 1
        blti    r5, 12, one, last
last:   sw      r11, r60, 4
joined: add     r16, r10, r11
        sw      r16, r60, 8
        exit
