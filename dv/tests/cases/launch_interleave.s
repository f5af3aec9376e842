# two workgroups of twelve launched with alternating headers, more warps than slots, each warp reading its partner after a barrier
.warps 24
.wgsize 12
.init r0 gtid
.init r1 warp
.init r2 rand
.init r3 tid
.knob launch_order interleave
.knob lsu_latency_max 40

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        shli    r61, r1, 8
        shli    r62, r3, 2
        add     r61, r61, r62
        addi    r61, r61, 0x300000
        add     r10, r2, r1
        sw      r10, r61, 0
        bar
        xori    r11, r61, 0x100
        lw      r12, r11, 0
        sw      r12, r60, 0
        exit
