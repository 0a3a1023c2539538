        .org 0
        .entry start
start:  j main

        .org 0x800
        j handler
        .org 0xa00
        j handler

        .org 0xc00
trap:   j trap

        .org 0x1000
handler:
        addi r20, r20, 1 | reti

        .org 0x2000
main:
        movi r29, zx:0x800
        mtc vbase, r29
        lih i3, hi(0x00201000)
        movi r27, i3:lo(0x00201000)
        movi r29, 1
        . | sw r29, [r27+0x010] | sw r29, [r27+0x014]
        . | lw r29, [r27+0x014]
        movi r29, 1
        mtc status, r29
        loop0 1000, spin_end
        addi r21, r21, 1
spin_end:
        trap 31
