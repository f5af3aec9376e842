# more launches than slots, each with twelve initial registers, while the running warps write back on three units in every cycle they can (DR24)
.warps 28
.wgsize 1
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 rand
.init r4 rand
.init r5 rand
.init r6 rand
.init r7 rand
.init r8 rand
.init r9 rand
.init r10 rand
.init r11 rand
.init r12 rand
.knob writeback_stall 0
.knob dispatch_stall 0
.knob alu_latency_min 1
.knob alu_latency_max 3
.knob mul_latency_min 2
.knob mul_latency_max 6
.knob sfu_latency_min 2
.knob sfu_latency_max 6
.knob launch_beat_wait_limit 64
.max_cycles 400000

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r13, 0
again:  add     r20, r1, r2
        mullo   r21, r3, r4
        popc    r22, r5
        add     r23, r7, r8
        mulhu   r24, r9, r10
        clz     r25, r11
        add     r1, r20, r12
        xor     r3, r6, r9
        rotli   r5, r5, 1
        addi    r13, r13, 1
        blti    r13, 8, again, stored
stored: xor3    r26, r1, r3, r5
        add3    r26, r26, r21, r22
        xor3    r26, r26, r23, r24
        add     r26, r26, r25
        sw      r26, r60, 0
        exit
