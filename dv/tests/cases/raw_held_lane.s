# read-after-write pairs on sub-warps whose lanes write different banks, while other warps keep reads waiting long enough to become urgent
.warps 16
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 tid
.init r7 warp
.init r10 rand
.init r11 rand
.init r12 rand
.init r13 rand
.init r14 rand
.init r15 rand
.knob alu_latency_min 1
.knob alu_latency_max 4
.knob writeback_stall 0
.knob dispatch_stall 0
.max_cycles 400000

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        movi    r5, 0
        andi    r4, r7, 1
        beqi    r4, 1, readers, readers

# thread t stays when its row equals its lane modulo four, so the lanes of one register sit in four banks
        andi    r4, r3, 3
        shri    r6, r3, 4
        bne     r4, r6, done, done
pair:   add     r20, r1, r2
        xor     r21, r20, r1
        add     r22, r21, r20
        sub     r1, r22, r2
        rotl    r2, r20, r21
        addi    r5, r5, 1
        blti    r5, 20, pair, stored
stored: sw      r1, r60, 0
        sw      r2, r60, 4
done:   exit

# three-source reads with no destination, and writes, on every bank
readers:
        add3    -, r10, r11, r12
        xor3    -, r13, r14, r15
        add3    r16, r10, r12, r14
        maj     -, r11, r13, r15
        add3    -, r12, r13, r10
        xor3    r17, r11, r14, r15
        choose  -, r10, r13, r14
        add3    -, r15, r11, r12
        addi    r5, r5, 1
        blti    r5, 20, readers, read
read:   xor     r18, r16, r17
        sw      r18, r60, 8
        exit
