        .equ WINDOW, 0x80040000
        .equ FAR, 0x80050000
        .org 0
        .entry start
start:  lih i0, hi(WINDOW) | lih i1, hi(FAR) | movi r5, 0
        movi r1, i0:lo(WINDOW) | movi r2, i1:lo(FAR) | movi r3, 0x40
        lih i2, 0x00001
        movi r4, 0 | movi r6, i2:0 | movi r7, i2:0x040
        mtc ag0.base, r1
        mtc ag0.len, r6
        mtc ag0.strd, r3
        mtc ag1.base, r2
        mtc ag1.len, r4
        mtc ag1.strd, r7

; Forever: dirty lines in a 4 KB window, store misses walking far lines, and a load miss
again:  addi r5, r5, 1 | sw r5, ag0 | sd r4, ag1
        addi r4, r4, 3 | lw r8, [r2+0x7c0] | sh r5, [r1+0x22]
        addi r2, r2, 0x400 | . | sb r4, ag0
        j again

; Trap vector: spin if anything traps
        .org 0x400
halt:   j halt
