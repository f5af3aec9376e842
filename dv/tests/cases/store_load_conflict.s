# stores whose operand reads wait on conflicting banks, each followed by a load of the same address in the same warp
.warps 16
.init r0 gtid
.init r4 rand
.init r8 rand
.init r12 rand
.init r20 rand
.init r24 rand
.knob dispatch_stall 10
.knob alu_latency_max 3
.knob lsu_latency_max 12

        shli    r60, r0, 6
        addi    r60, r60, 0x100000
        addi    r28, r60, 0
        mov     r29, r28
        movi    r5, 0

# r4 to r32 step four share a bank, r29 and r33 sit in another
round:  add3    r16, r4, r8, r12
        add3    r32, r20, r24, r12
        add3    r36, r4, r20, r8
        xor3    r40, r24, r16, r32
        sw      r24, r28, 0
        lw      r33, r29, 0
        add3    r24, r24, r36, r40
        sw      r33, r60, 4
        sw      r24, r28, 0
        lw      r37, r29, 0
        xor     r41, r37, r33
        addi    r5, r5, 1
        shli    r45, r5, 2
        add     r45, r45, r60
        sw      r41, r45, 8
        blti    r5, 12, round, done
done:   exit
