        .org 0
        .entry start
start:  j main

        .org 0xa00
        j handler

        .org 0xc00
trap:   j trap

        .org 0x1000
handler:
        addi r20, r20, 1 | lih i1, 0x00203
        movi r21, i1:0x000 | . | loop1 3, handler_end
        addi r22, r22, 5 | . | lih i1, 0x00055
        addi r23, r22, i1:0x0aa
handler_end:
        mfc r24, ilevel
        reti

        .org 0x2000
main:
        movi r29, zx:0x800
        mtc vbase, r29
        lih i3, hi(0x00201000)
        movi r28, i3:lo(0x00201000)
        movi r29, 1
        . | sw r29, [r28+0x014]
        . | sw r0, [r28+0x020]
        . | lw r29, [r28+0x014]
        movi r29, 1 | movi r25, 0
        mtc status, r29
        movi r27, 48

outer:
trigger:
        nop
        loop0 3, short_end
        addi r1, r1, 1 | addi r2, r2, 3
        add r3, r3, r1 | . | lih i0, 0x12345
short_end:
        movi r4, i0:0x678
        loop0 2, long_end
        add r5, r5, r1 | sub r6, r6, r2 | xor r7, r7, r3
        lih i0, 0x0abcd
        addi r8, r8, i0:0x123 | addi r9, r9, 1 | addi r10, r10, 2
        add r11, r11, r8 | lih i2, 0x00777
        ori r12, r11, i2:0x777 | sll r13, r11, r2
        xor r14, r14, r12 | add r15, r15, r13
long_end:
        addi r27, r27, -1
        bne r27, r25, outer
        trap 31
