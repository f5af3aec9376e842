# more launches than slots, each warp ending in an exit, an illegal-instruction trap or a stack-overflow trap while fetch runs late
.warps 36
.wgsize 1
.init r0 gtid
.init r1 warp
.init r3 tid
.knob fetch_latency_min 12
.knob fetch_latency_max 40

        shli    r60, r0, 4
        addi    r60, r60, 0x100000
        sw      r1, r60, 0
        andi    r4, r1, 3
        beqi    r4, 1, illegal_op, illegal_op
        beqi    r4, 2, illegal_unit, illegal_unit
        beqi    r4, 3, deep, deep
        sw      r3, r60, 4
        exit
        sw      r0, r60, 0
        sw      r0, r60, 4
        exit

illegal_op:
        sw      r3, r60, 8
        raw     unit=4 op=9
        sw      r0, r60, 0
        sw      r0, r60, 8
        exit

illegal_unit:
        sw      r3, r60, 8
        raw     unit=6 op=0
        sw      r0, r60, 0
        sw      r0, r60, 8
        exit

# one thread leaves per level, the sixteenth push overflows
deep:   sw      r3, r60, 12
        beqi    r3, 0, end0, end0
        beqi    r3, 1, end1, end1
        beqi    r3, 2, end2, end2
        beqi    r3, 3, end3, end3
        beqi    r3, 4, end4, end4
        beqi    r3, 5, end5, end5
        beqi    r3, 6, end6, end6
        beqi    r3, 7, end7, end7
        beqi    r3, 8, end8, end8
        beqi    r3, 9, end9, end9
        beqi    r3, 10, end10, end10
        beqi    r3, 11, end11, end11
        beqi    r3, 12, end12, end12
        beqi    r3, 13, end13, end13
        beqi    r3, 14, end14, end14
        beqi    r3, 15, end15, end15
        sw      r0, r60, 12
end15:
        sw      r0, r60, 12
end14:
        sw      r0, r60, 8
end13:
        sw      r0, r60, 4
end12:
        sw      r0, r60, 0
end11:
        sw      r0, r60, 12
end10:
        sw      r0, r60, 8
end9:
        sw      r0, r60, 4
end8:
        sw      r0, r60, 0
end7:
        sw      r0, r60, 12
end6:
        sw      r0, r60, 8
end5:
        sw      r0, r60, 4
end4:
        sw      r0, r60, 0
end3:
        sw      r0, r60, 12
end2:
        sw      r0, r60, 8
end1:
        sw      r0, r60, 4
end0:
        sw      r0, r60, 0
        exit
