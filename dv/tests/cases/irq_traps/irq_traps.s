        .org 0
        .entry start
start:  j main

        .org 0xa00
        addi r20, r20, 1 | reti

        .org 0xc00
        mfc r21, cause
        addi r22, r22, 1 | . | rte

        .org 0x2000
main:
        movi r29, zx:0x800
        mtc vbase, r29
        lih i3, hi(0x00201000)
        movi r27, i3:lo(0x00201000)
        movi r29, 1 | movi r25, 0
        . | sw r29, [r27+0x014]
        . | sw r0, [r27+0x020]
        . | lw r29, [r27+0x014]
        movi r29, 1
        mtc status, r29
        movi r26, 80

outer:
trigger:
        nop
        addi r1, r1, 1 | addi r2, r2, 2
        addi r3, r3, 3
        trap 3
        addi r4, r4, 4 | xor r5, r5, r1
        . | . | trap 7
        add r6, r6, r5
        addi r26, r26, -1
        bne r26, r25, outer
        trap 31
