# quarter-full warps: launched with sixteen threads, or thinned by early exits to one thread per column and to one thread
.warps 6
.threads_list 16 64 16 64 1 33
.init r0 gtid
.init r1 rand
.init r3 tid
.knob mul_latency_max 10

        shli    r60, r0, 6
        addi    r60, r60, 0x100000
        mov     r10, r1
        mullo   r10, r10, r3
        popc    r11, r10
        sw      r10, r60, 0

# keep the diagonal, one thread in every lane column
        andi    r4, r3, 15
        shri    r4, r4, 2
        shri    r5, r3, 4
        beq     r4, r5, diagonal, diagonal
        sw      r11, r60, 4
        exit
diagonal:
        add3    r12, r10, r11, r3
        mulhu   r13, r12, r1
        brev    r14, r13
        sw      r12, r60, 8
        sw      r14, r60, 12
        lw      r15, r60, 8
        add     r15, r15, r14
        sw      r15, r60, 16

# keep a single thread
        bnei    r3, 37, single, single
        sw      r15, r60, 20
        exit
single: mad     r16, r15, r15, r3
        clz     r17, r16
        sw      r16, r60, 24
        sw      r17, r60, 28
        exit
