# four full warps keep the first fetch group requesting and the slow SFU out of credits while warp 4, a full warp in the next group, needs four SFU credits per instruction; overdue and short of credits, it must reserve the SFU and be picked within the wait bound
.warps 5
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 rand
.init r4 rand
.init r5 rand
.init r6 rand
.init r7 rand
.init r8 rand
.init r63 warp
.knob sfu_interval 3
.knob sfu_latency_min 120
.knob sfu_latency_max 120
.knob alu_latency_min 1
.knob alu_latency_max 2
.knob dispatch_stall 0
.knob writeback_stall 0
.knob warp_wait_limit 1000
.knob check_group_wait 128
.knob max_busy_group_moves 0

# the SFU keeps 40 sub-warps in flight at this latency and interval, above its 32 credits
        shli    r60, r0, 5
        addi    r60, r60, 0x100000
        movi    r30, 0
        movi    r9, 0
        bgei    r63, 4, outside, none

# the group: three SFU instructions in eight, folded once at the end
group:  popc    r10, r1
        add     r11, r2, r3
        mullo   r12, r4, r5
        clz     r13, r6
        xor     r14, r7, r8
        mullo   r15, r1, r2
        brev    r16, r3
        sub     r17, r4, r6
        rotli   r1, r1, 3
        addi    r9, r9, 1
        blti    r9, 14, group, group_done
group_done:
        xor3    r30, r10, r11, r12
        add3    r30, r30, r13, r14
        xor3    r30, r30, r15, r16
        add     r30, r30, r17
        sw      r30, r60, 0
        sw      r1, r60, 4
        exit

# the full warp outside the group, mostly SFU
outside:
        popc    r10, r1
        clz     r11, r2
        add     r30, r10, r11
        brev    r12, r3
        bswap   r13, r4
        xor3    r30, r30, r12, r13
        popc    r14, r5
        clz     r15, r6
        add3    r30, r30, r14, r15
        rotli   r1, r1, 5
        addi    r9, r9, 1
        blti    r9, 3, outside, outside_done
outside_done:
        sw      r30, r60, 0
        sw      r1, r60, 4
        exit
