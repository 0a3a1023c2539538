        .equ REGS, 0x00200000
        .equ RESULT, 0x00101000
        .org 0
        .entry start
start:  lih i0, hi(REGS) | lih i1, hi(RESULT)
        movi r20, i0:lo(REGS) | movi r21, i1:lo(RESULT) | movi r5, -1

; ID and CONFIG, then a store to each, which is dropped
        . | lw r1, [r20+0x30] | lw r2, [r20+0x34]
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r5, [r20+0x30] | sw r5, [r20+0x34]
        . | lw r3, [r20+0x30] | lw r4, [r20+0x34]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
