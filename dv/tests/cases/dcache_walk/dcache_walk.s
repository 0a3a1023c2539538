        .equ DCACHE, 0x00203800
        .equ RANGE, 0x80060000
        .org 0
        .entry start
start:  lih i0, hi(DCACHE) | lih i1, hi(RANGE) | movi r5, 0
        movi r20, i0:lo(DCACHE) | movi r1, i1:lo(RANGE) | movi r2, 0x123
        addi r3, r1, 0x1ff | movi r4, 1 | movi r6, 3

; Store misses to eight lines, then a clean of exactly those lines while their fills are out
        addi r2, r2, 1 | sw r2, [r1+0] | sw r2, [r1+0x44]
        addi r2, r2, 1 | sh r2, [r1+0x80] | sb r2, [r1+0xc3]
        addi r2, r2, 1 | sw r2, [r1+0x100] | sd r2, [r1+0x148]
        addi r2, r2, 1 | sw r2, [r1+0x180] | sw r2, [r1+0x1fc]
        . | sw r1, [r20+0] | sw r3, [r20+4]
        . | sw r4, [r20+8]
clean:  . | lw r12, [r20+0xc]
        andi r12, r12, 1
        bne r12, r5, clean
spin:   j spin

; Trap vector: spin if anything traps
        .org 0x400
halt:   j halt
