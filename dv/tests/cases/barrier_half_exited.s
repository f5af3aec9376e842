# two workgroups of eight whose upper halves exit before the barrier, each remaining warp reading a partner's slow stores after it
.warps 16
.wgsize 8
.init r0 gtid
.init r1 warp
.init r2 rand
.init r3 tid
.knob lsu_latency_min 40
.knob lsu_latency_max 200

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        shli    r61, r1, 8
        shli    r62, r3, 2
        add     r61, r61, r62
        addi    r61, r61, 0x300000
        andi    r4, r1, 7
        blti    r4, 4, stay, stay
        sw      r2, r60, 0
        exit

# first barrier, whole warps
stay:   mullo   r10, r2, r1
        sw      r10, r61, 0
        bar
        xori    r11, r61, 0x100
        lw      r12, r11, 0
        sw      r12, r60, 4

# second barrier, with some threads of warp two of each group gone
        bnei    r4, 2, keep, keep
        andi    r5, r3, 1
        beqi    r5, 0, keep, keep
        exit
keep:   add     r13, r12, r3
        sw      r13, r61, 0x20000
        bar
        xori    r14, r61, 0x200
        lw      r15, r14, 0x20000
        sw      r15, r60, 8
        exit
