        .org 0
        .entry start
start:  movi r1, 0
spin:   addi r1, r1, 1
        j spin

; Trap vector: spin if anything traps
        .org 0x400
halt:   j halt
