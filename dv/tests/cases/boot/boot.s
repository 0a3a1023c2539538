        .equ D2A_SET, 0x48
        .equ D2A_MSG0, 0xc0
        .org 0
        .entry start
start:  lih i0, 0x00200 | lih i1, 0xb0075
        movi r1, i0:0 | movi r2, i1:0x123 | movi r3, 1
        . | sw r2, [r1+D2A_MSG0]
        . | sw r3, [r1+D2A_SET]
        . | lw r4, [r1+D2A_MSG0]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
