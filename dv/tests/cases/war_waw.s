# writes right after reads and right after slow writes of the same register, in the same warp
.warps 8
.init r0 gtid
.init r1 rand
.init r2 rand
.init r4 rand
.init r8 rand
.init r12 rand
.init r16 rand
.knob mul_latency_min 20
.knob mul_latency_max 60
.knob sfu_latency_min 10
.knob sfu_latency_max 40
.knob alu_latency_max 2

        shli    r60, r0, 6
        addi    r60, r60, 0x100000
        movi    r5, 0

# the slow write first, then a fast one to the same register
round:  mullo   r20, r1, r2
        movi    r20, 5
        add     r20, r20, r5
        sw      r20, r60, 0
        popc    r21, r1
        xori    r21, r2, 0x3c
        sw      r21, r60, 4
        mulhu   r22, r1, r2
        clz     r22, r2
        sw      r22, r60, 8

# reads from one bank, then a fast write of one of the sources
        add3    r24, r4, r8, r12
        movi    r8, 0x77
        mad     r28, r12, r16, r4
        addi    r12, r5, 1
        xor3    r32, r16, r4, r12
        mov     r16, r32
        sw      r24, r60, 12
        sw      r28, r60, 16
        sw      r32, r60, 20
        sw      r16, r60, 24

# a store reading a register rewritten right after it
        sw      r4, r60, 28
        movi    r4, 0
        lw      r36, r60, 28
        add     r4, r36, r8
        sw      r4, r60, 32

        rotli   r1, r1, 3
        addi    r2, r2, 1
        add     r8, r8, r1
        addi    r5, r5, 1
        blti    r5, 6, round, done
done:   exit
