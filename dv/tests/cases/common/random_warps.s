# random sources in r1 to r16, and 128 bytes of memory per thread from r60
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 rand
.init r4 rand
.init r5 rand
.init r6 rand
.init r7 rand
.init r8 rand
.init r9 rand
.init r10 rand
.init r11 rand
.init r12 rand
.init r13 rand
.init r14 rand
.init r15 rand
.init r16 rand

        shli    r60, r0, 7
        addi    r60, r60, 0x100000
        addi    r61, r60, 64
