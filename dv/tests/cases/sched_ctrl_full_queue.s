# warps loop on NOP and JMP and others exit after a few control instructions while one-row ALU streams fill the former queue behind units that mostly refuse dispatch; the ALU warps must keep their turns
.warps 28
.wgsize 1
.threads 16
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 rand
.init r4 rand
.init r5 rand
.init r6 rand
.init r7 rand
.init r63 warp
.knob dispatch_stall 85
.knob writeback_stall 30
.knob warp_wait_limit 2000
.max_cycles 400000

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r30, 0
        andi    r62, r63, 3
        beqi    r62, 0, alu, alu
        beqi    r62, 3, leave, leave

# control loop: eighteen NOP and JMP for each ALU branch
ctrl:   nop
        jmp     ctrl1
ctrl1:  nop
        nop
        jmp     ctrl2
ctrl2:  nop
        nop
        nop
        jmp     ctrl3
ctrl3:  nop
        jmp     ctrl4
ctrl4:  nop
        nop
        jmp     ctrl5
ctrl5:  nop
        nop
        nop
        jmp     ctrl6
ctrl6:  addi    r30, r30, 1
        blti    r30, 12, ctrl, ctrl_done
ctrl_done:
        sw      r30, r60, 0
        exit

# warps that exit after a few control instructions
leave:  nop
        nop
        jmp     leave1
leave1: nop
        exit

# one-row ALU stream, stores at the end
alu:
.include common/alu_spread.s
.include common/alu_stream.s
        addi    r30, r30, 1
        blti    r30, 3, stream, alu_done
alu_done:
        sw      r32, r60, 0
        sw      r45, r60, 4
        sw      r59, r60, 8
        exit
