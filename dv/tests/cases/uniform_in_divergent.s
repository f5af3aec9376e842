# branches taken by all or by none of a divergent path's threads, whose conditions differ on the inactive threads
.warps 2
.init r0 gtid
.init r3 tid
.knob alu_latency_max 8

        shli    r60, r0, 6
        addi    r60, r60, 0x100000
        movi    r10, 0

        blti    r3, 20, lower, join
        ori     r10, r10, 0x1
        bgei    r3, 20, upper_all, upper_join
        ori     r10, r10, 0x2
upper_all:
        ori     r10, r10, 0x4
        blti    r3, 20, upper_join, upper_join
        ori     r10, r10, 0x8
upper_join:
        sw      r10, r60, 0
        jmp     join
lower:  ori     r10, r10, 0x10
        blti    r3, 20, lower_all, lower_join
        ori     r10, r10, 0x20
lower_all:
        ori     r10, r10, 0x40
        bgei    r3, 20, lower_join, lower_join
        ori     r10, r10, 0x80
        andi    r5, r3, 3
        bnei    r5, 0, deeper, lower_join
        ori     r10, r10, 0x100
        jmp     lower_join
deeper: bnei    r3, 99, lower_join, lower_join
        ori     r10, r10, 0x200
lower_join:
        sw      r10, r60, 4
join:   addi    r10, r10, 1
        sw      r10, r60, 8

# a uniform loop inside the divergent part
        movi    r11, 0
        movi    r12, 0
        bgei    r3, 50, spin_done, spin_done
spin:   addi    r12, r12, 3
        addi    r11, r11, 1
        blti    r11, 5, spin, spin_done
spin_done:
        sw      r12, r60, 12
        exit
