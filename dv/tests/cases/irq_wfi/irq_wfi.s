        .org 0
        .entry start
start:  j main

        .org 0x800
        j doorbell0
        .org 0x9c0
        j soft28

        .org 0xc00
# Only the stray RETI at the end may trap, with ILLEGAL in slot 2
trap:   mfc r28, cause
        movi r19, 0x41
        . | . | bne r28, r19, hang
        trap 31
hang:   j hang

        .org 0x1000
doorbell0:
        . | lw r1, [r26+0x080] | movi r2, 1
        . | sw r2, [r26+0x044]
        . | lw r3, [r27+0x040]
        addi r20, r20, 1 | reti

soft28:
        mfc r4, ilevel
        . | lw r5, [r27+0x000]
        addi r21, r21, 1 | reti

        .org 0x2000
main:
        movi r29, zx:0x800
        mtc vbase, r29
        lih i3, hi(0x00200000)
        movi r26, i3:lo(0x00200000)
        lih i3, hi(0x00201000)
        movi r27, i3:lo(0x00201000)
        lih i3, 0x10000
        movi r29, i3:0x001
        . | sw r29, [r27+0x010]
        movi r29, 1
        . | sw r29, [r27+0x014]
        movi r29, 3
        . | sw r29, [r27+0x020]
        lih i3, 0x00020
        movi r29, i3:0x000
        . | sw r29, [r27+0x02c]
        movi r29, 1
        . | sw r29, [r27+0x030]
        . | lw r29, [r27+0x014]
        movi r29, 1
        mtc status, r29

# Sleeps until the AP rings doorbell 0, and the handler runs before the next bundle
        wfi
        addi r22, r22, 1

# With IE clear, irq_i wakes the core and no entry follows
        mtc status, r0
        wfi
        addi r23, r23, 1
        . | sw r0, [r27+0x014]
        . | lw r29, [r27+0x014]

# A request already pending when WFI commits lets it fall through
        lih i3, 0x10000
        movi r29, i3:0x000
        . | sw r29, [r27+0x008]
        . | lw r29, [r27+0x000]
        wfi
        addi r24, r24, 1
        movi r29, 1
        mtc status, r29
        nop
        nop
        nop
        nop

# RETI with no handler running traps
        reti
        addi r25, r25, 1
        j hang
