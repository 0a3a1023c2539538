        .org 0
        .entry start
start:  lih i0, 0x80000 | lih i2, 0x12345 | .
        movi r1, i0:0 | movi r2, i2:0x678 | movi r3, -3
        movi r7, 72 | movi r30, 0 | movi r31, 400

; stores over 28 KB, so lines are evicted dirty and filled again
wloop:  . | sw r2, [r1+0] | sd r2, [r1+8]
        add r2, r2, r3 | sh r3, [r1+18] | sb r2, [r1+33]
        addi r30, r30, 1 | add r1, r1, r7 | .
        bne r30, r31, wloop

; read everything back, two loads per bundle
        movi r1, i0:0 | movi r30, 0 | movi r20, 0
rloop:  . | lw r10, [r1+0] | ld r12, [r1+8]
        add r20, r20, r10 | lhu r14, [r1+18] | lbu r15, [r1+33]
        add r20, r20, r12 | lh r16, [r1+18] | lw r17, [r1+12]
        addi r30, r30, 1 | add r1, r1, r7 | .
        bne r30, r31, rloop
        trap 31

        .org 0x400
halt:   j halt
