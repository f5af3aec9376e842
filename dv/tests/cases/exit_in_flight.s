# warps that exit while their sub-warps are still in collectors and units, with later launches reusing the slots
.warps 28
.wgsize 2
.init r0 gtid
.init r1 rand
.init r3 tid
.knob mul_latency_min 60
.knob mul_latency_max 200
.knob sfu_latency_min 40
.knob sfu_latency_max 150
.knob lsu_latency_min 80
.knob lsu_latency_max 250
.knob min_dispatch_after_stop 1

        shli    r60, r0, 5
        addi    r60, r60, 0x100000
        mullo   r10, r1, r3
        clz     r11, r1
        sw      r1, r60, 0

# some threads leave early, with work still outstanding
        bgei    r3, 40, rest, rest
        mulhu   r12, r1, r1
        brev    r13, r1
        sw      r3, r60, 4
        exit
rest:   mullo   r14, r10, r11
        sw      r14, r60, 8
        popc    r15, r14
        mad     r16, r1, r1, r1
        sw      r15, r60, 12
        exit

# never reached, corrupts the results if run
        sw      r0, r60, 0
        sw      r0, r60, 4
        sw      r0, r60, 8
        sw      r0, r60, 12
        exit
