        .org 0
        .entry start
start:  lih i0, 0x80000 | lih i1, 0x7ffff | lih i2, 0x80008
        movi r2, i0:0 | movi r3, i0:0 | movi r4, i2:0

; Two products of +2^46 sum to 2^47, which needs 49 bits
        movi r10, 0 | movi r11, 0 | movi r12, 0
        dmac r10, r2, r4, 0 | dmac r11, r2, r4, 16
        dmac r12, r2, r4, 47 | dmacs r13, r2, r4, 16
        dmacs r14, r2, r4, 0 | dmac r15, r2, r4, 48
        dmac r16, r2, r4, 63 | dmul r17, r2, r3, r4, 16
        dmul r18, r2, r3, r4, 0 | dmul r19, r2, r3, r4, 31

; Corner results go to the DTCM for the NumPy check
        lih i3, 0x00100
        movi r1, i3:0x800
        . | sw r10, [r1+0] | sw r11, [r1+4]
        . | sw r12, [r1+8] | sw r13, [r1+12]
        . | sw r14, [r1+16] | sw r15, [r1+20]
        . | sw r16, [r1+24] | sw r17, [r1+28]
        . | sw r18, [r1+32] | sw r19, [r1+36]

; Opposite signs
        movi r6, i1:0xfff | movi r7, i0:0 | lih i3, 0x7fff8
        movi r8, i3:0 | movi r9, -1 | movi r20, 0
        dmac r20, r6, r8, 15 | dmacs r21, r6, r8, 0
        dmac r22, r6, r9, 0 | dmul r23, r6, r7, r9, 0

; Saturating accumulate into extreme accumulators
        movi r24, i1:0xfff | movi r25, i0:0 | movi r26, i0:0
        dmacs r24, r2, r4, 20 | dmacs r25, r6, r8, 0
        dmacs r26, r2, r4, 63 | movi r27, 5

; Back-to-back accumulate in both slots mixed with the three-register form
        movi r28, 0 | movi r29, 0 | movi r30, 1000
        movi r2, 123 | movi r3, -456 | movi r4, i2:0x321
        dmac r28, r2, r4, 3 | dmac r29, r2, r4, 1
        dmac r28, r2, r4, 3 | dmac r29, r2, r4, 1
        dmul r30, r2, r3, r4, 2 | dmac r28, r2, r4, 0
        dmac r29, r2, r4, 0 | dmul r27, r28, r29, r4, 0
        dmac r28, r2, r4, 2 | dmac r29, r28, r4, 2
        dmac r28, r28, r4, 0 | dmac r29, r28, r4, 0
        add r1, r28, r29 | dmac r30, r28, r4, 5
        dmac r30, r2, r4, 5 | dmacs r27, r2, r4, 5
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
