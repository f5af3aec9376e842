# one busy member holds the active fetch group (warps 1 to 3 exit at once) while twelve one-row warps run the dependency-free stream from outside it; every outside warp must be picked well before the group wait limit
.warps 16
.threads 16
.init r63 warp
.knob dispatch_stall 0
.knob writeback_stall 0
.knob fetch_latency_max 1
.knob check_group_wait 32

# one initial register, so that the launches are short and the outside warps run together
        tid     r0
        shli    r1, r63, 6
        add     r0, r0, r1
        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        xori    r1, r0, 0x5a3c
        rotli   r2, r0, 11
        addi    r3, r1, 0x71f
        xor     r4, r2, r3
        rotli   r5, r4, 19
        sub     r6, r5, r1
        xori    r7, r6, 0x2b9e
        movi    r30, 0
        movi    r31, 6
        beqi    r63, 0, busy, busy
        blti    r63, 4, leave, leave
        jmp     spread

# warp 0 runs the stream longest, so the group never stalls
busy:   movi    r31, 45
spread:
.include common/alu_spread.s
.include common/alu_stream.s
        addi    r30, r30, 1
        blt     r30, r31, stream, done
done:   sw      r32, r60, 0
        sw      r45, r60, 4
        sw      r59, r60, 8
leave:  exit
