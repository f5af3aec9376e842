# issue-slot use with sixteen full warps, each loop of eight ALU instructions and one unit-stride load of lines that no earlier load read, the next instruction reading its result
.include common/perf_warps.s
.init r8 rand
.knob memory_latency_min 100
.knob memory_latency_max 300
.knob memory_short_percent 0
.knob memory_ready_percent 100
.knob target_slot_use 0.70
.knob check_line_reads 1

        shli    r60, r0, 2
        addi    r60, r60, 0x100000
        shli    r61, r0, 4
        addi    r61, r61, 0x200000
        movi    r30, 0
        movi    r46, 0

# each pass moves every warp on by the 4 KB that all sixteen warps read
slot:   lw      r40, r60, 0
        add     r41, r40, r2
        xor     r42, r3, r4
        sub     r43, r5, r6
        rotl    r44, r7, r8
        add     r46, r46, r41
        addi    r60, r60, 4096
        addi    r30, r30, 1
        blti    r30, 24, slot, done
done:   sw      r46, r61, 0
        sw      r42, r61, 4
        sw      r44, r61, 8
        exit
