#refused 0x80040000 0x8004003f
        .org 0
        .entry start
start:  lih i0, 0x80040
        movi r1, i0:0
        . | lw r2, [r1+0x10]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
