        .equ IRQC, 0x00201000
        .equ DCACHE, 0x00203800
        .equ DMA0, 0x00204000
        .equ DESC, 0x00100400
        .equ SOURCE, 0x00100800
        .equ SYNC, 0x00100000
        .equ LINES, 0x80030000
        .org 0
        .entry start
start:  j main

        .org 0x800
        j trap
        .org 0xa00
        j handler32

        .org 0xc00
trap:   j trap

; Drop the line the squashed load waits for, then read it again
        .org 0x1000
handler32:
dma_wait:
        . | lw r29, [r16+4]
        andi r29, r29, 1
        bne r29, r0, dma_wait
        . | sw r1, [r20+0] | sw r1, [r20+4]
        movi r29, 2
        . | sw r29, [r20+8]
drop:   . | lw r29, [r20+12]
        andi r29, r29, 1
        bne r29, r0, drop
        . | lw r10, [r1+8] | ld r12, [r1+0]
        . | lw r14, [r1+60] | sw r10, [r24+0x100]
        addi r21, r21, 1 | reti

        .org 0x2000
main:   movi r29, zx:0x800
        mtc vbase, r29
        lih i0, hi(IRQC) | lih i1, hi(DCACHE) | lih i2, hi(SYNC)
        movi r27, i0:lo(IRQC) | movi r20, i1:lo(DCACHE) | movi r24, i2:lo(SYNC)
        lih i0, hi(LINES) | lih i1, hi(DMA0)
        movi r2, i0:lo(LINES) | movi r16, i1:lo(DMA0) | movi r3, 1
        movi r21, 0
        movi r29, 255
        . | sw r29, [r27+0x014]
        . | sw r0, [r27+0x030]
        . | lw r29, [r27+0x014]
        mtc status, r3

; Each round waits for the AP, then misses on a fresh line
round:  . | lw r5, [r24+0]
        bne r5, r3, round
        loop0 60, settle
        add r6, r6, r3
settle:
        slli r7, r3, 8
        add r1, r2, r7
        . | lw r11, [r1+8]
        . | sw r11, [r24+0x104]
        addi r3, r3, 1
        movi r8, 5
        bne r3, r8, round

; Round five has the DMA write the line, behind a longer transfer of its own
        lih i0, hi(DESC) | lih i1, hi(SOURCE) | lih i2, hi(LINES + 0x1000)
        movi r17, i0:lo(DESC) | movi r18, i1:lo(SOURCE) | movi r19, i2:lo(LINES + 0x1000)
        lih i0, 0x00010 | lih i1, 0x00010
        movi r22, i0:256 | movi r23, i1:64 | addi r15, r17, 32
        addi r14, r18, 256 | addi r1, r2, 0x500 | movi r13, 2
        . | sw r18, [r17+0] | sw r19, [r17+4]
        . | sw r22, [r17+8] | sw r0, [r17+12]
        . | sw r15, [r17+16] | sw r0, [r17+20]
        . | sw r14, [r15+0] | sw r1, [r15+4]
        . | sw r23, [r15+8] | sw r0, [r15+12]
        . | sw r0, [r15+16] | sw r13, [r15+20]
        . | sw r17, [r16+8]
dma_round:
        . | lw r5, [r24+0]
        bne r5, r3, dma_round
        movi r13, 1
        . | sw r13, [r16+0]
        . | lw r11, [r1+8]
        . | sw r11, [r24+0x104]
        trap 31
