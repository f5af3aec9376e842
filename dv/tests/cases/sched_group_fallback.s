# one busy member holds the active fetch group (warps 1 to 3 exit at once) while fifteen one-row warps run the dependency-free stream from outside it; every outside warp must be picked well before the group wait limit
.warps 16
.threads 16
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
.knob fetch_latency_max 1
.knob check_group_wait 32

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r30, 0
        movi    r31, 3
        beqi    r63, 0, busy, busy
        blti    r63, 4, leave, leave
        jmp     spread

# warp 0 runs the stream longest, so the group never stalls
busy:   movi    r31, 30
spread:
.include common/alu_spread.s
.include common/alu_stream.s
        addi    r30, r30, 1
        blt     r30, r31, stream, done
done:   sw      r32, r60, 0
        sw      r45, r60, 4
        sw      r59, r60, 8
leave:  exit
