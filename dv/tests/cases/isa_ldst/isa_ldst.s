        .equ DATA, 0x100000
        .org 0
        .entry start
start:  lih i0, 0x00100 | lih i1, 0x89abc | lih i2, 0x00101
        movi r1, i0:0 | movi r2, i1:0xdef | movi r3, -2
        movi r20, i2:0 | movi r4, 0x123 | movi r5, i1:0
        movi r6, 0

; Base plus offset, every size, signed and unsigned
        . | sw r2, [r1+0] | sw r3, [r1+4]
        . | sd r2, [r1+8] | sh r2, [r1+16]
        . | sb r2, [r1+18] | sb r3, [r1+19]
        . | lb r10, [r1+0] | lbu r11, [r1+0]
        . | lh r12, [r1+2] | lhu r13, [r1+2]
        . | lw r14, [r1+4] | ld r16, [r1+8]
        . | lb r18, [r1+19] | lhu r19, [r1+18]
        . | lw r21, [r1+16] | ld r22, [r1+0]
        . | sw r4, [r20-4] | lw r24, [r20-4]
        . | sw r5, [r6+i0:0x020] | lw r25, [r20+zx:0x7fc]

; Linear address generator with a negative stride
        movi r6, i0:0x100 | movi r7, 0 | movi r8, -4
        mtc ag0.base, r6
        mtc ag0.len, r7
        mtc ag0.strd, r8
        movi r9, 12
        mtc ag0.idx, r9
        add r2, r2, r3 | sw r2, ag0
        add r2, r2, r3 | sw r2, ag0
        add r2, r2, r3 | sw r2, ag0
        . | lw r10, ag0
        mtc ag0.idx, r9
        . | lw r11, ag0
        . | lw r12, ag0
        . | lw r13, ag0

; Modulo address generators, forward and backward, two in one bundle
        movi r6, i0:0x200 | movi r7, 24 | movi r8, 8
        mtc ag1.base, r6
        mtc ag1.len, r7
        mtc ag1.strd, r8
        movi r6, i0:0x300 | movi r7, 12 | movi r8, -4
        mtc ag2.base, r6
        mtc ag2.len, r7
        mtc ag2.strd, r8
        . | sd r2, ag1 | sw r3, ag2
        . | sd r4, ag1 | sw r4, ag2
        . | sd r2, ag1 | sw r2, ag2
        . | ld r14, ag1 | lw r16, ag2
        . | ld r18, ag1 | lw r17, ag2
        . | ld r22, ag1 | lw r19, ag2
        . | lh r23, ag2 | lb r24, ag1
        mfc r25, ag1.idx
        mfc r26, ag2.idx

; Bit-reversed address generator over 8 words
        movi r6, i0:0x400 | movi r7, 0 | movi r8, 16
        mtc ag3.base, r6
        mtc ag3.strd, r8
        movi r9, 8
        mtc agbrev, r9
        movi r10, 0 | . | sw r10, ag3
        movi r10, 1 | . | sw r10, ag3
        movi r10, 2 | . | sw r10, ag3
        movi r10, 3 | . | sw r10, ag3
        movi r10, 4 | . | sw r10, ag3
        movi r10, 5 | . | sw r10, ag3
        movi r10, 6 | . | sw r10, ag3
        movi r10, 7 | . | sw r10, ag3
        . | ld r10, [r6+0] | ld r12, [r6+8]
        . | ld r14, [r6+16] | ld r16, [r6+24]
        mfc r18, ag3.idx
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
