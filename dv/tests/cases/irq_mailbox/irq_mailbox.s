        .org 0
        .entry start
start:  j main

        .org 0x800
        j doorbell0
        .org 0x810
        j doorbell1
        .org 0x820
        j doorbell2

        .org 0xc00
trap:   j trap

        .org 0x1000
doorbell0:
        . | lw r1, [r26+0x080]
        xori r2, r1, -1 | movi r3, 1
        . | sw r2, [r26+0x0c0] | sw r3, [r26+0x044]
        . | lw r4, [r27+0x040]
        . | sw r3, [r26+0x048]
        addi r20, r20, 1 | reti

doorbell1:
        . | lw r5, [r26+0x084]
        lih i1, 0x00001
        addi r6, r5, i1:0x111 | movi r7, 2
        . | sw r6, [r26+0x0c4] | sw r7, [r26+0x044]
        . | lw r8, [r27+0x040]
        . | sw r7, [r26+0x048]
        addi r20, r20, 1 | reti

# The AP rings doorbell 2 again while this handler runs, before it clears the bit.
doorbell2:
        . | lw r9, [r26+0x088] | loop0 400, spin_end
        addi r10, r10, 1
spin_end:
        . | lw r11, [r26+0x044]
        movi r12, 4
        . | sw r12, [r26+0x044]
        . | lw r13, [r26+0x044]
        . | lw r14, [r27+0x000]
        . | sw r9, [r26+0x0c8] | sw r12, [r26+0x048]
        addi r20, r20, 1 | reti

        .org 0x2000
main:
        movi r29, zx:0x800
        mtc vbase, r29
        lih i3, hi(0x00200000)
        movi r26, i3:lo(0x00200000)
        lih i3, hi(0x00201000)
        movi r27, i3:lo(0x00201000)
        movi r29, 7 | movi r20, 0 | movi r21, 3
        . | sw r29, [r27+0x010]
        . | sw r0, [r27+0x020]
        . | lw r29, [r27+0x010]
        movi r29, 1
        mtc status, r29
wait_all:
        addi r22, r22, 1
        bne r20, r21, wait_all
        . | lw r23, [r26+0x044]
        trap 31
