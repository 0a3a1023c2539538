        .org 0
        .entry start
start:  lih i0, 0x80000 | lih i1, 0x7ffff | lih i2, 0xfedcb
        movi r1, i0:0 | movi r2, i1:0xfff | movi r3, -1
        movi r4, i2:0xa98 | movi r5, 3 | movi r6, -7

        mul r10, r1, r1 | mulh r11, r1, r1
        mulhu r12, r1, r1 | mulq r13, r1, r1
        mulq r14, r1, r2 | mulq r15, r2, r2
        mul r16, r4, r6 | mulh r17, r4, r6
        mulhu r18, r3, r3 | mulh r19, r3, r3
        mulw r20, r1, r1 | mulwu r22, r1, r1
        mulw r24, r4, r2 | mulwu r26, r3, r4
        mulq r10, r3, r3 | mulq r11, r5, r6

; Dependent uses at distance one and two
        mul r12, r5, r6
        add r13, r12, r5
        mul r14, r13, r13 | movi r15, 1
        nop
        add r16, r14, r15 | mulw r20, r14, r13
        add r17, r20, r21 | mulhu r18, r20, r21
        add r19, r18, r17
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
