# sixteen warps with random sources in r1 to r7, and units that never stall
.warps 16
.init r0 gtid
.init r1 rand
.init r2 rand
.init r3 rand
.init r4 rand
.init r5 rand
.init r6 rand
.init r7 rand
.knob dispatch_stall 0
.knob writeback_stall 0
