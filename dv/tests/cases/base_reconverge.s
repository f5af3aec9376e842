# divergence from the base entry and reconvergence to it, after which a uniform loop runs through the old rpc again
.warps 2
.init r0 gtid
.init r3 tid
.knob alu_latency_max 12

        shli    r60, r0, 6
        addi    r60, r60, 0x100000
        movi    r10, 0
        movi    r11, 0

        blti    r3, 24, left, join
        addi    r10, r10, 7
        jmp     join
left:   addi    r10, r10, 3
join:   addi    r11, r11, 1
        add     r10, r10, r11
        sw      r10, r60, 0
        blti    r11, 4, left, none

# the pc right after the old rpc, reached by straight-line code
        sw      r11, r60, 4
        bgei    r3, 8, tail, tail
        addi    r10, r10, 100
tail:   sw      r10, r60, 8
        blti    r11, 5, join, none
        sw      r11, r60, 12
        exit
