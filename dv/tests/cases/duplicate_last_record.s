# every warp's last record is presented twice, the copy right after the original is taken and while its writes may still be held (DR22)
.warps 24
.threads_list 64 16 64 33 64 1 64 48 64 16 64 33 64 1 64 48 64 16 64 33 64 1 64 48
.wgsize 1
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 rand
.init r4 rand
.knob duplicate_last_record 1
.knob writeback_stall 0
.knob dispatch_stall 0
.knob alu_latency_min 1
.knob alu_latency_max 4
.knob mul_latency_min 2
.knob mul_latency_max 12
.knob lsu_latency_max 2

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r5, 0
work:   add3    r10, r1, r2, r3
        xor3    r11, r2, r3, r4
        maj     r12, r1, r3, r4
        add     r1, r10, r11
        xor     r2, r11, r12
        addi    r5, r5, 1
        blti    r5, 16, work, stored
stored: sw      r1, r60, 0
        sw      r2, r60, 4

# the last records write registers
        add3    r20, r1, r2, r12
        mullo   r21, r1, r2
        mulhu   r22, r2, r1
        exit
