# read-after-write chains through every unit and through memory, each result feeding the next instruction
.warps 4
.threads_list 64 64 40 16
.init r0 gtid
.init r1 rand
.init r2 rand
.knob mul_latency_max 12
.knob sfu_latency_max 12
.knob lsu_latency_max 20

        shli    r60, r0, 6
        addi    r60, r60, 0x100000
        shli    r61, r0, 4
        addi    r61, r61, 0x200000
        mov     r10, r1
        movi    r5, 0

chain:  addi    r10, r10, 0x9e3779b9
        mullo   r10, r10, r2
        popc    r11, r10
        rotl    r10, r10, r11
        sw      r10, r61, 0
        lw      r12, r61, 0
        mad     r10, r12, r12, r11
        brev    r10, r10
        xor3    r10, r10, r12, r2
        clz     r13, r10
        add     r10, r10, r13
        mulhu   r14, r10, r1
        sub     r10, r10, r14
        bswap   r10, r10
        addi    r5, r5, 1
        blti    r5, 10, chain, done
done:   sw      r10, r60, 0
        sw      r11, r60, 4
        sw      r12, r60, 8
        sw      r14, r60, 12
        exit
