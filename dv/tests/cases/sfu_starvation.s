# one full warp (four SFU credits per instruction) among fifteen one-row warps that take every SFU credit as it returns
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
.knob sfu_interval 3
.knob sfu_latency_min 120
.knob sfu_latency_max 120
.knob dispatch_stall 0
.knob writeback_stall 0
.knob warp_wait_limit 1000

# the SFU keeps about 40 sub-warps in flight at this latency and interval, above its 32 credits,
# so credits come back one at a time and a one-row warp takes each of them
        shli    r60, r0, 5
        addi    r60, r60, 0x100000
        movi    r30, 0
        movi    r9, 0

loop:   popc    r10, r1
        clz     r11, r2
        brev    r12, r3
        bswap   r13, r4
        popc    r14, r5
        clz     r15, r6
        brev    r16, r7
        bswap   r17, r8
        add3    r30, r30, r10, r11
        xor3    r30, r30, r12, r13
        add3    r30, r30, r14, r15
        xor3    r30, r30, r16, r17
        rotli   r1, r1, 3
        addi    r2, r2, 7
        addi    r9, r9, 1
        blti    r9, 6, loop, done
done:   sw      r30, r60, 0
        sw      r1, r60, 4
        exit
