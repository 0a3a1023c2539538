        .equ DMA0, 0x00204000
        .equ DESC, 0x00110000
        .equ RESULT, 0x00113000
        .org 0
        .entry start
start:  lih i0, hi(DMA0) | lih i1, hi(DESC) | lih i2, hi(RESULT)
        movi r20, i0:lo(DMA0) | movi r21, i1:lo(DESC) | movi r7, i2:lo(RESULT)
        movi r9, 1 | movi r25, 0

; Descriptor address outside the DTCM
        movi r8, 256
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait0:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait0
        . | lw r12, [r20+16]
        . | sw r10, [r7+0] | sw r12, [r7+4]

; SRC not 16-byte aligned
        lih i3, hi(0x80200008)
        movi r1, i3:lo(0x80200008)
        lih i3, hi(0x00111000)
        movi r2, i3:lo(0x00111000)
        lih i3, hi(0x00010040)
        movi r3, i3:lo(0x00010040)
        movi r4, 0
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait1:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait1
        . | lw r12, [r20+16]
        . | sw r10, [r7+8] | sw r12, [r7+12]

; DTCM to DTCM, a direction not listed
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00010040)
        movi r3, i3:lo(0x00010040)
        movi r4, 0
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait2:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait2
        . | lw r12, [r20+16]
        . | sw r10, [r7+16] | sw r12, [r7+20]

; Second row below 0x8000_0000
        lih i3, hi(0x80000000)
        movi r1, i3:lo(0x80000000)
        lih i3, hi(0x00111000)
        movi r2, i3:lo(0x00111000)
        lih i3, hi(0x00020010)
        movi r3, i3:lo(0x00020010)
        lih i3, hi(0x0010fff0)
        movi r4, i3:lo(0x0010fff0)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait3:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait3
        . | lw r12, [r20+16]
        . | sw r10, [r7+24] | sw r12, [r7+28]

; No rows, done at once
        lih i3, hi(0x80200000)
        movi r1, i3:lo(0x80200000)
        lih i3, hi(0x00111000)
        movi r2, i3:lo(0x00111000)
        movi r3, 64
        movi r4, 0
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait4:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait4
        . | lw r12, [r20+16]
        . | sw r10, [r7+32] | sw r12, [r7+36]

; Into region 0, which is LIVE
        lih i3, hi(0x80200000)
        movi r1, i3:lo(0x80200000)
        lih i3, hi(0x00000800)
        movi r2, i3:lo(0x00000800)
        lih i3, hi(0x00010040)
        movi r3, i3:lo(0x00010040)
        movi r4, 0
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait5:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait5
        . | lw r12, [r20+16]
        . | sw r10, [r7+40] | sw r12, [r7+44]

; To DRAM, the write answered SLVERR
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0x80300000)
        movi r2, i3:lo(0x80300000)
        lih i3, hi(0x00010040)
        movi r3, i3:lo(0x00010040)
        movi r4, 0
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait6:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait6
        . | lw r12, [r20+16]
        . | sw r10, [r7+48] | sw r12, [r7+52]

; Into region 4, which has no ways
        lih i3, hi(0x80200000)
        movi r1, i3:lo(0x80200000)
        lih i3, hi(0x00020000)
        movi r2, i3:lo(0x00020000)
        lih i3, hi(0x00010040)
        movi r3, i3:lo(0x00010040)
        movi r4, 0
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait7:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait7
        . | lw r12, [r20+16]
        . | sw r10, [r7+56] | sw r12, [r7+60]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
