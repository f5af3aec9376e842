# warp 0 traps on an illegal instruction with four slow loads outstanding while warps 1 to 3 of its fetch group wait on their own loads; the active group must move to warps 4 to 7 while warp 0 drains, and their work ends before the drain does
.warps 8
.threads_list 64 64 64 64 16 16 16 16
.init r63 warp
.knob lsu_latency_min 400
.knob lsu_latency_max 450
.knob mul_latency_min 80
.knob mul_latency_max 100
.knob dispatch_stall 0
.knob writeback_stall 0
.knob min_stopped_group_moves 1

        shli    r60, r63, 8
        addi    r60, r60, 0x100000
        bgei    r63, 4, other, none
        beqi    r63, 0, trapper, trapper

# warps 1 to 3: a load and its use
        lw      r40, r60, 0
        add     r41, r40, r63
        sw      r41, r60, 16
        exit

trapper:
        lw      r40, r60, 0
        lw      r41, r60, 4
        lw      r42, r60, 8
        lw      r43, r60, 12
        raw     unit=4 op=7
        sw      r40, r60, 16
        exit

# warps 4 to 7 wait on a slow multiply until group 0 has stalled, then run one-row ALU work that ends before the loads of warps 1 to 3 return
other:  mullo   r9, r63, r63
        tid     r1
        addi    r2, r9, 0x3c5
        xor     r3, r1, r2
        rotli   r4, r3, 7
        add     r5, r4, r1
        xori    r6, r5, 0x1234
        sub     r7, r6, r3
        movi    r30, 0
loop:   add     r10, r1, r2
        xor     r11, r3, r4
        sub     r12, r5, r6
        rotl    r13, r7, r1
        andn    r14, r2, r5
        or      r15, r6, r3
        add     r16, r4, r7
        xor     r17, r1, r6
        add3    r18, r10, r11, r12
        xor3    r19, r13, r14, r15
        add3    r20, r16, r17, r18
        xor     r1, r19, r20
        addi    r30, r30, 1
        blti    r30, 2, loop, loop_done
# no store, so that these warps leave no slow work behind their exit
loop_done:
        exit
