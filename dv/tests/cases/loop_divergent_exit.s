# loops whose threads leave in different iterations, bottom-tested and top-tested, with slow branch records
.warps 3
.threads_list 64 64 29
.init r0 gtid
.init r1 rand
.init r3 tid
.knob alu_latency_min 4
.knob alu_latency_max 24
.knob fetch_latency_max 2

        shli    r60, r0, 7
        addi    r60, r60, 0x100000
        andi    r4, r1, 7
        addi    r4, r4, 1
        movi    r5, 0
        movi    r10, 1

# bottom-tested loop, one to eight iterations per thread
again:  mullo   r10, r10, r1
        addi    r10, r10, 7
        shli    r6, r5, 2
        add     r6, r6, r60
        sw      r10, r6, 0
        addi    r5, r5, 1
        blt     r5, r4, again, after
after:  sw      r5, r60, 64
        sw      r10, r60, 68

# top-tested loop with its own trip count
        shri    r7, r1, 29
        movi    r8, 0
        movi    r11, 0
head:   bge     r8, r7, done, done
        add     r11, r11, r8
        xor     r11, r11, r3
        addi    r8, r8, 1
        jmp     head
done:   sw      r11, r60, 72

# nested loop, the inner trip count depending on the outer index
        movi    r12, 0
        movi    r13, 0
outer:  movi    r14, 0
inner:  addi    r13, r13, 1
        addi    r14, r14, 1
        add     r15, r12, r3
        andi    r15, r15, 3
        bge     r15, r14, inner, inner_done
inner_done:
        addi    r12, r12, 1
        blt     r12, r4, outer, outer_done
outer_done:
        sw      r13, r60, 76
        exit
