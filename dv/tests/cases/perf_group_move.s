# fetch groups: the four warps of the first group wait on slow loads while the other twelve run a dependency-free ALU stream, so the active group must move off a stalled group to keep the slot busy
.include common/perf_warps.s
.init r63 warp
.knob lsu_latency_min 100
.knob lsu_latency_max 300
.knob target_issue_rate 0.9

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r30, 0
        bgei    r63, 4, spread, none

# slow loads, each read by the next instruction
        sw      r1, r60, 0
loads:  lw      r40, r60, 0
        add     r41, r40, r2
        sw      r41, r60, 0
        addi    r30, r30, 1
        blti    r30, 12, loads, loaded
loaded: sw      r41, r60, 4
        exit

spread:
.include common/alu_spread.s

.include common/alu_stream.s
        addi    r30, r30, 1
        blti    r30, 8, stream, done
done:   sw      r32, r60, 0
        sw      r41, r60, 4
        sw      r50, r60, 8
        sw      r59, r60, 12
        exit
