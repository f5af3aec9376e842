# packed sub-warps whose lanes read one register from different banks and finish in different cycles, while other warps write into those banks
.warps 16
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 tid
.init r7 warp
.init r10 rand
.init r11 rand
.init r12 rand
.init r13 rand
.knob alu_latency_min 1
.knob alu_latency_max 3
.knob mul_latency_max 8
.knob writeback_stall 0
.knob dispatch_stall 10
.max_cycles 400000

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r5, 0
        andi    r4, r7, 1
        beqi    r4, 1, writers, writers

# two patterns per warp: row = lane mod 4 (one sub-warp, four banks), and two threads per
# even lane in rows that differ across lanes (two sub-warps)
        andi    r4, r3, 3
        shri    r6, r3, 4
        seq     r8, r4, r6
        andi    r4, r3, 2
        shri    r4, r4, 1
        andi    r6, r6, 1
        seq     r9, r4, r6
        andi    r4, r3, 1
        seqi    r4, r4, 0
        and     r9, r9, r4
        or      r8, r8, r9
        beqi    r8, 0, done, done
reads:  add     r20, r1, r2
        add3    r21, r1, r2, r20
        mullo   r22, r1, r21
        xor3    r23, r20, r21, r1
        add     r1, r23, r22
        mov     r2, r20
        addi    r5, r5, 1
        blti    r5, 16, reads, stored
stored: sw      r1, r60, 0
        sw      r2, r60, 4
done:   exit

# full-mask writes into every bank of every lane
writers:
        add     r14, r10, r11
        xor     r15, r12, r13
        sub     r16, r11, r12
        add     r17, r13, r10
        xor     r10, r14, r15
        add     r11, r16, r17
        rotli   r12, r12, 7
        addi    r13, r13, 9
        addi    r5, r5, 1
        blti    r5, 16, writers, wrote
wrote:  sw      r10, r60, 8
        sw      r11, r60, 12
        exit
