        .equ DRAM, 0x80010000
        .org 0
        .entry start
start:  lih i0, hi(DRAM) | movi r2, 0x5a5
        movi r1, i0:lo(DRAM)
        . | sw r2, [r1+0]
spin:   j spin

; Trap vector: spin if anything traps
        .org 0x400
halt:   j halt
