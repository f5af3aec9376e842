# issue rate on a dependency-free two-source ALU stream with random registers and up to sixteen quarter-full warps, each keeping one thread per lane column in a row drawn by a hash of warp and lane
.include common/perf_warps.s
.resident_warps 16
.init r61 lane
.init r62 row
.init r63 warp
.knob target_issue_rate 0.9
.knob check_collect_p99 6

# keep the thread whose row matches its column's hash, so every column keeps one
        shli    r31, r63, 4
        add     r31, r31, r61
        movi    r59, 0x9e3779b9
        mullo   r31, r31, r59
        shri    r31, r31, 30
        beq     r31, r62, keep, keep
        exit

keep:
        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r30, 0

.include common/alu_spread.s

.include common/alu_stream.s
        addi    r30, r30, 1
        blti    r30, 32, stream, done
done:   sw      r32, r60, 0
        sw      r41, r60, 4
        sw      r50, r60, 8
        sw      r59, r60, 12
        exit
