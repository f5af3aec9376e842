# issue rate on a dependency-free two-source ALU stream with random registers, up to sixteen full warps and always-ready units
.include common/perf_warps.s
.resident_warps 16
.knob target_issue_rate 0.9
.knob check_collect_p99 6
.max_cycles 65000

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r30, 0

.include common/alu_spread.s

.include common/alu_stream.s
        addi    r30, r30, 1
        blti    r30, 16, stream, done
done:   sw      r32, r60, 0
        sw      r41, r60, 4
        sw      r50, r60, 8
        sw      r59, r60, 12
        exit
