# four full warps keep the first fetch group requesting in every cycle, with the former queue mostly full, while warp 4, in the next group, goes overdue at every instruction; it must be served in place and the group must stay
.warps 5
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 rand
.init r4 rand
.init r5 rand
.init r6 rand
.init r7 rand
.init r63 warp
.knob dispatch_stall 0
.knob writeback_stall 0
.knob check_group_wait 96
.knob max_busy_group_moves 0

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r30, 0
        bgei    r63, 4, outside, none

# the group: ALU and MUL work without loads, so it never has a reason to move
group:  add     r10, r1, r2
        mullo   r11, r3, r4
        xor     r12, r5, r6
        mullo   r13, r7, r1
        sub     r14, r2, r3
        mullo   r15, r4, r5
        rotl    r16, r6, r7
        mullo   r17, r1, r3
        andn    r18, r2, r4
        mullo   r19, r5, r7
        or      r20, r6, r1
        mullo   r21, r2, r6
        add     r22, r3, r7
        mullo   r23, r4, r1
        xor     r24, r5, r2
        mullo   r25, r6, r3
        addi    r30, r30, 1
        blti    r30, 12, group, group_done
group_done:
        xor3    r26, r10, r11, r12
        add3    r26, r26, r13, r14
        xor3    r26, r26, r15, r16
        add3    r26, r26, r17, r18
        xor3    r26, r26, r19, r20
        add3    r26, r26, r21, r22
        xor3    r26, r26, r23, r24
        add     r26, r26, r25
        sw      r26, r60, 0
        exit

# the warp outside, each instruction free of dependences on the one before
outside:
        add     r10, r1, r2
        xor     r11, r3, r4
        sub     r12, r5, r6
        rotl    r13, r7, r1
        andn    r14, r2, r5
        or      r15, r6, r3
        add     r16, r4, r7
        xor     r17, r1, r6
        sub     r18, r2, r3
        rotr    r19, r5, r4
        add3    r20, r10, r11, r12
        xor3    r21, r13, r14, r15
        add3    r22, r16, r17, r18
        xor3    r23, r19, r20, r21
        add     r24, r22, r23
        sw      r24, r60, 0
        exit
