        .equ DMA, 0x00204000
        .equ DESCS, 0x00110000
        .equ RESULT, 0x00110100
        .org 0
        .entry start
start:  lih i0, hi(DMA) | lih i1, hi(DESCS) | lih i2, hi(RESULT)
        movi r20, i0:lo(DMA) | movi r21, i1:lo(DESCS) | movi r7, i2:lo(RESULT)
        movi r25, 0 | movi r8, 2 | movi r9, 1

; Channel 0 and 1 read 8 KB each from DRAM into the DTCM, channel 2 writes 4 KB to DRAM
        lih i0, hi(0x80600000) | lih i1, hi(0x00114000) | lih i2, 0x00012
        movi r1, i0:lo(0x80600000) | movi r2, i1:lo(0x00114000) | movi r3, i2:0
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r25, [r21+12]
        . | sw r8, [r21+20]
        lih i0, hi(0x80610000) | lih i1, hi(0x00116000)
        movi r1, i0:lo(0x80610000) | movi r2, i1:lo(0x00116000)
        . | sw r1, [r21+32] | sw r2, [r21+36]
        . | sw r3, [r21+40] | sw r25, [r21+44]
        . | sw r8, [r21+52]
        lih i0, hi(0x00118000) | lih i1, hi(0x80620000) | lih i2, 0x00011
        movi r1, i0:lo(0x00118000) | movi r2, i1:lo(0x80620000) | movi r3, i2:0
        . | sw r1, [r21+64] | sw r2, [r21+68]
        . | sw r3, [r21+72] | sw r25, [r21+76]
        . | sw r8, [r21+84]
        addi r10, r21, 32 | addi r11, r21, 64
        . | sw r21, [r20+8] | sw r10, [r20+0x28]
        . | sw r11, [r20+0x48]
        . | sw r9, [r20+0] | sw r9, [r20+0x20]
        . | sw r9, [r20+0x40]

; Abort channel 0 once 2 KB of it have landed, while channel 1 still bursts
        movi r12, 2047
landed: . | lw r13, [r20+0xc]
        bge r12, r13, landed
        . | sw r8, [r20+0]
idle0:  . | lw r13, [r20+4]
        andi r14, r13, 1
        bne r14, r25, idle0
        . | lw r15, [r20+0xc] | sw r13, [r7+4]
        . | sw r15, [r7+0]
idle1:  . | lw r13, [r20+0x24]
        andi r14, r13, 1
        bne r14, r25, idle1
        . | sw r13, [r7+8]
idle2:  . | lw r13, [r20+0x44]
        andi r14, r13, 1
        bne r14, r25, idle2
        . | sw r13, [r7+12]
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
