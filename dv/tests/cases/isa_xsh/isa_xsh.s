        .org 0
        .entry start
start:  lih i0, 0x89abc | lih i1, 0x01234 | lih i2, 0xfff00
        movi r2, i0:0xdef | movi r3, i1:0x567 | movi r4, 0
        movi r5, 31 | movi r6, 4 | movi r7, 32

        fsr r10, r2, r4 | fsl r11, r2, r4
        fsr r12, r2, r5 | fsl r13, r2, r5
        fsr r14, r2, r6 | fsl r15, r2, r7
        fsri r16, r2, 0 | fsli r17, r2, 31
        fsri r18, r2, 16 | fsli r19, r2, 1
        cls r20, r2 | cls r21, r3
        movi r8, 0 | movi r9, -1 | movi r1, i2:0
        cls r22, r8 | cls r23, r9
        cls r24, r1 | movi r25, i2:0x000

        exts r10, r2, 0, 32 | extu r11, r2, 0, 32
        exts r12, r2, 4, 8 | extu r13, r2, 4, 8
        exts r14, r2, 31, 1 | extu r15, r2, 31, 1
        exts r16, r3, 12, 20 | extu r17, r3, 0, 1
        movi r18, -1 | movi r19, 0 | movi r20, 0x55
        ins r18, r20, 0, 4 | ins r19, r20, 28, 4
        ins r20, r2, 0, 32 | ins r21, r3, 31, 1

; Insert reads rd as its third operand, so back-to-back inserts chain
        ins r22, r2, 8, 8
        ins r22, r3, 16, 8
        ins r22, r20, 24, 8
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
