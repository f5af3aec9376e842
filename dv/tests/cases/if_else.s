# divergent if/else nested two deep, with work and stores on every path and after each join
.warps 4
.threads_list 64 64 48 21
.init r0 gtid
.init r1 rand
.init r3 tid
.knob alu_latency_max 10
.knob mul_latency_max 20

        shli    r60, r0, 6
        addi    r60, r60, 0x100000
        andi    r4, r1, 3
        movi    r10, 100

        blti    r4, 2, low, outer_join
        mullo   r10, r10, r1
        bnei    r4, 3, high_two, inner_high
        addi    r10, r10, 33
        sw      r10, r60, 0
        jmp     inner_high
high_two:
        subi    r10, r10, 17
        sw      r10, r60, 4
inner_high:
        xori    r10, r10, 0x55
        jmp     outer_join
low:    addi    r10, r10, 1
        beqi    r4, 0, low_zero, inner_low
        mulhu   r10, r10, r1
        sw      r10, r60, 8
        jmp     inner_low
low_zero:
        popc    r10, r1
        sw      r10, r60, 12
inner_low:
        shli    r10, r10, 3
outer_join:
        add     r10, r10, r3
        sw      r10, r60, 16

# else on the taken side and an empty then
        andi    r5, r3, 1
        bnei    r5, 0, odd, parity_join
        addi    r10, r10, 1000
        jmp     parity_join
odd:    subi    r10, r10, 1000
parity_join:
        sw      r10, r60, 20
        bgei    r3, 40, tail_join, tail_join
        mullo   r10, r10, r10
tail_join:
        sw      r10, r60, 24
        exit
