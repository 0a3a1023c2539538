        .equ DRAM, 0x80010000
        .equ SWEEP, 0x80020000
        .equ DCACHE, 0x00203800
        .org 0
        .entry start
start:  lih i0, hi(DRAM) | lih i1, hi(DCACHE) | lih i2, 0x12345
        movi r1, i0:lo(DRAM) | movi r20, i1:lo(DCACHE) | movi r2, i2:0x678
        movi r3, -2 | movi r4, 0x5a | movi r5, 0

; Every size in one line, loads right behind the stores and in one bundle with them
        . | sw r2, [r1+0] | sw r3, [r1+4]
        . | sd r2, [r1+8] | sh r2, [r1+16]
        . | sb r2, [r1+18] | sb r3, [r1+19]
        . | lb r10, [r1+0] | lbu r11, [r1+0]
        . | lh r12, [r1+2] | lhu r13, [r1+2]
        . | lw r14, [r1+4] | ld r16, [r1+8]
        . | lb r18, [r1+19] | lhu r19, [r1+18]
        . | sw r4, [r1+36] | lw r21, [r1+36]
        . | sb r4, [r1+37] | lw r22, [r1+36]
        . | ld r24, [r1+32] | sh r3, [r1+62]

; Lines never written read the DRAM contents
        . | lw r10, [r1+64] | ld r12, [r1+136]
        . | lbu r14, [r1+1000] | lh r15, [r1+2046]

; Three dirty lines of one set, 8 KB apart, so each install evicts a dirty victim
        lih i3, hi(DRAM + 0x2000) | lih i0, hi(DRAM + 0x4000)
        movi r6, i3:lo(DRAM + 0x2000) | movi r7, i0:lo(DRAM + 0x4000)
        . | sw r2, [r6+0] | sw r3, [r7+4]
        . | sw r4, [r1+8] | sd r2, [r6+48]
        . | lw r10, [r1+0] | lw r11, [r6+0]
        . | lw r12, [r7+4] | ld r14, [r6+48]
        . | sb r2, [r7+63] | lbu r16, [r1+19]
        . | ld r18, [r1+8] | lw r21, [r7+60]

; A sweep over 32 KB writes every line twice the size of the cache, then reads it back
        lih i3, hi(SWEEP)
        movi r8, i3:lo(SWEEP) | movi r9, 0 | movi r10, 64
        mtc ag0.base, r8
        mtc ag0.len, r9
        mtc ag0.strd, r10
        mtc ag1.base, r8
        mtc ag1.len, r9
        mtc ag1.strd, r10
        movi r11, 0 | movi r12, 8 | movi r13, 0
        mtc ag0.idx, r11
        mtc ag1.idx, r12
        loop0 512, sweep_end
        addi r2, r2, 3 | sw r2, ag0 | sw r2, ag1
sweep_end:
        mtc ag0.idx, r11
        loop0 512, read_end
        . | lw r14, ag0
        add r13, r13, r14
read_end:

; Clean and invalidate everything, then read the lines again from DRAM
        lih i3, hi(DRAM) | lih i0, hi(DRAM + 0x1ffff)
        movi r8, i3:lo(DRAM) | movi r9, i0:lo(DRAM + 0x1ffff) | movi r10, 3
        . | sw r8, [r20+0] | sw r9, [r20+4]
        . | sw r10, [r20+8]
poll:   . | lw r11, [r20+12]
        andi r11, r11, 1
        bne r11, r5, poll
        . | ld r14, [r1+0] | ld r16, [r1+8]
        . | ld r18, [r6+48] | lw r21, [r7+60]
        . | lw r22, [r8+0x7c0] | lw r23, [r8+0x44]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
