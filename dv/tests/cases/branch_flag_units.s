# MUL, SFU and LSU instructions with the branch flag set, which counts on the ALU alone, so every result is written and the stream goes on at pc + 1
.warps 4
.threads_list 64 37 16 50
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 tid
.init r4 rand
.knob alu_latency_max 20
.knob mul_latency_max 30
.knob sfu_latency_max 30
.knob lsu_latency_max 40

        shli    r60, r0, 7
        addi    r60, r60, 0x100000
        mov     r61, r60
        movi    r5, 0
        andi    r6, r4, 15

# mullo, popc, sw and lw, each result read at once
round:  raw     unit=1 op=0x00 d=10 a=1 b=2 branch=1 target=wrong rpc=wrong
        raw     unit=2 op=0x01 d=11 a=10 branch=1 target=wrong rpc=wrong
        raw     unit=3 op=0x01 a=61 b=10 imm=0 branch=1 target=wrong rpc=wrong
        raw     unit=3 op=0x00 d=12 a=61 imm=0 branch=1 target=wrong rpc=wrong
        add     r13, r12, r11
        sw      r13, r61, 4

# the same on both paths of a branch that splits the threads at random from the second round on
        bltu    r6, r5, low, join
        addi    r14, r11, 1
        raw     unit=3 op=0x01 a=61 b=14 imm=8 branch=1 target=wrong rpc=wrong
        jmp     join
low:    raw     unit=1 op=0x00 d=15 a=11 b=3 branch=1 target=wrong rpc=wrong
        raw     unit=2 op=0x01 d=15 a=15 branch=1 target=wrong rpc=wrong
        raw     unit=3 op=0x01 a=61 b=15 imm=8 branch=1 target=wrong rpc=wrong
join:   rotli   r1, r1, 5
        xor     r2, r2, r12
        addi    r61, r61, 12
        addi    r5, r5, 1
        blti    r5, 6, round, tail
tail:   raw     unit=3 op=0x00 d=16 a=60 imm=4 branch=1 target=wrong rpc=wrong
        sw      r16, r60, 124
        exit

# reached only when a flagged instruction is taken as a branch
wrong:  movi    r20, 0xbad
        sw      r20, r60, 120
        exit
