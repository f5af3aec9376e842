# nesting to exactly sixteen stack entries, one thread leaving per level, then unwinding join by join
.warps 2
.init r0 gtid
.init r3 tid
.knob alu_latency_max 10
.knob min_stack_depth 16

        shli    r60, r0, 6
        addi    r60, r60, 0x100000
        movi    r10, 0

# one thread leaves at each level
        beqi    r3, 0, end0, end0
        addi    r10, r10, 1
        beqi    r3, 1, end1, end1
        addi    r10, r10, 2
        beqi    r3, 2, end2, end2
        addi    r10, r10, 3
        beqi    r3, 3, end3, end3
        addi    r10, r10, 4
        beqi    r3, 4, end4, end4
        addi    r10, r10, 5
        beqi    r3, 5, end5, end5
        addi    r10, r10, 6
        beqi    r3, 6, end6, end6
        addi    r10, r10, 7
        beqi    r3, 7, end7, end7
        addi    r10, r10, 8
        beqi    r3, 8, end8, end8
        addi    r10, r10, 9
        beqi    r3, 9, end9, end9
        addi    r10, r10, 10
        beqi    r3, 10, end10, end10
        addi    r10, r10, 11
        beqi    r3, 11, end11, end11
        addi    r10, r10, 12
        beqi    r3, 12, end12, end12
        addi    r10, r10, 13
        beqi    r3, 13, end13, end13
        addi    r10, r10, 14
        beqi    r3, 14, end14, end14
        addi    r10, r10, 15
        sw      r10, r60, 0

# unwind, each join running with one more thread
end14:
        xori    r10, r10, 16384
end13:
        xori    r10, r10, 8192
end12:
        xori    r10, r10, 4096
end11:
        xori    r10, r10, 2048
end10:
        xori    r10, r10, 1024
end9:
        xori    r10, r10, 512
end8:
        xori    r10, r10, 256
end7:
        xori    r10, r10, 32768
end6:
        xori    r10, r10, 16384
end5:
        xori    r10, r10, 8192
end4:
        xori    r10, r10, 4096
end3:
        xori    r10, r10, 2048
end2:
        xori    r10, r10, 1024
end1:
        xori    r10, r10, 512
end0:
        xori    r10, r10, 256
        sw      r10, r60, 4
        exit
