        .org 0
        .entry start
start:  j main

# Sources 24 to 31, one vector of 16 bytes each
        .org 0x980
        j nest24
        .org 0x990
        j nest25
        .org 0x9a0
        j nest26
        .org 0x9b0
        j nest27
        .org 0x9c0
        j nest28
        .org 0x9d0
        j nest29
        .org 0x9e0
        j nest30
        .org 0x9f0
        j nest31

        .org 0xc00
trap:   j trap

        .org 0x1000
# Each handler logs IRQ_ACTIVE, then raises the next more urgent source and
# loads an interrupt register so the SET0 store drains and the entry follows.
nest24:
        . | lw r1, [r27+0x040]
        . | sw r1, [r25+0x000]
        lih i2, hi(0x02000000)
        movi r2, i2:lo(0x02000000)
        . | sw r2, [r27+0x008]
        . | lw r3, [r27+0x010]
        addi r20, r20, 1 | reti

nest25:
        . | lw r1, [r27+0x040]
        . | sw r1, [r25+0x004]
        lih i2, hi(0x04000000)
        movi r2, i2:lo(0x04000000)
        . | sw r2, [r27+0x008]
        . | lw r3, [r27+0x010]
        addi r20, r20, 1 | reti

nest26:
        . | lw r1, [r27+0x040]
        . | sw r1, [r25+0x008]
        lih i2, hi(0x08000000)
        movi r2, i2:lo(0x08000000)
        . | sw r2, [r27+0x008]
        . | lw r3, [r27+0x010]
        addi r20, r20, 1 | reti

nest27:
        . | lw r1, [r27+0x040]
        . | sw r1, [r25+0x00c]
        lih i2, hi(0x10000000)
        movi r2, i2:lo(0x10000000)
        . | sw r2, [r27+0x008]
        . | lw r3, [r27+0x010]
        addi r20, r20, 1 | reti

nest28:
        . | lw r1, [r27+0x040]
        . | sw r1, [r25+0x010]
        lih i2, hi(0x20000000)
        movi r2, i2:lo(0x20000000)
        . | sw r2, [r27+0x008]
        . | lw r3, [r27+0x010]
        addi r20, r20, 1 | reti

nest29:
        . | lw r1, [r27+0x040]
        . | sw r1, [r25+0x014]
        lih i2, hi(0x40000000)
        movi r2, i2:lo(0x40000000)
        . | sw r2, [r27+0x008]
        . | lw r3, [r27+0x010]
        addi r20, r20, 1 | reti

nest30:
        . | lw r1, [r27+0x040]
        . | sw r1, [r25+0x018]
        lih i2, hi(0x80000000)
        movi r2, i2:lo(0x80000000)
        . | sw r2, [r27+0x008]
        . | lw r3, [r27+0x010]
        addi r20, r20, 1 | reti

nest31:
        . | lw r1, [r27+0x040]
        mfc r4, ilevel
        . | sw r1, [r25+0x01c] | sw r4, [r25+0x020]
        addi r20, r20, 1 | reti

        .org 0x2000
main:
        movi r29, zx:0x800
        mtc vbase, r29
        lih i3, hi(0x00201000)
        movi r27, i3:lo(0x00201000)
        lih i3, hi(0x00100400)
        movi r25, i3:lo(0x00100400)
        movi r20, 0 | movi r21, 8

# The boot OVL_COMMIT left source 27 (command ended) pending
        lih i3, hi(0x08000000)
        movi r29, i3:lo(0x08000000)
        . | sw r29, [r27+0x000]
        . | lw r29, [r27+0x000]

# Source 28 raised and cleared again by the core, with IE still clear
        lih i3, hi(0x10000000)
        movi r29, i3:lo(0x10000000)
        . | sw r29, [r27+0x008]
        . | lw r28, [r27+0x000]
        . | sw r29, [r27+0x000]
        . | lw r24, [r27+0x000]
        . | sw r28, [r25+0x028] | sw r24, [r25+0x02c]

# Source 24+k at priority 7-k
        lih i3, hi(0xff000000)
        movi r29, i3:lo(0xff000000)
        . | sw r29, [r27+0x010]
        lih i3, hi(0x01234567)
        movi r29, i3:lo(0x01234567)
        . | sw r29, [r27+0x02c]
        . | lw r29, [r27+0x010]
        movi r29, 1
        mtc status, r29

# Raise the least urgent one, and the chain runs eight levels deep
        lih i3, hi(0x01000000)
        movi r29, i3:lo(0x01000000)
        . | sw r29, [r27+0x008]
        . | lw r29, [r27+0x010]
wait_all:
        addi r22, r22, 1
        bne r20, r21, wait_all
        . | lw r23, [r27+0x040]
        . | sw r23, [r25+0x024]
        trap 31
