        .org 0
        .entry start
start:  movi r1, 5 | movi r2, 7
        add r3, r1, r2
        wfi
        addi r4, r3, 1
        mul r5, r4, r2
        trap 31

        .org 0x400
halt:   j halt
