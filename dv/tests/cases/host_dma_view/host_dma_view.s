        .equ DMA, 0x00204000
        .equ DESCS, 0x00110000
        .equ REGS, 0x00200000
        .equ SYNC, 0x00101000
        .org 0
        .entry start
start:  lih i0, hi(DMA) | lih i1, hi(DESCS) | lih i2, hi(REGS)
        movi r20, i0:lo(DMA) | movi r21, i1:lo(DESCS) | movi r22, i2:lo(REGS)
        lih i3, hi(SYNC)
        movi r23, i3:lo(SYNC) | movi r25, 0 | movi r8, 2
        movi r9, 1 | movi r16, 0x10 | movi r17, 5

; Channel 0 reads 8 KB, and the AP aborts it
        lih i0, hi(0x80600000) | lih i1, hi(0x00114000) | lih i2, 0x00012
        movi r1, i0:lo(0x80600000) | movi r2, i1:lo(0x00114000) | movi r3, i2:0
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r25, [r21+12]
        . | sw r8, [r21+20]

; Channel 1 reads 512 bytes with IRQ and WAIT, and waits on FRAME before 2 KB more
        lih i0, hi(0x80610000) | lih i1, hi(0x00116000) | lih i2, 0x00010
        movi r1, i0:lo(0x80610000) | movi r2, i1:lo(0x00116000) | movi r3, i2:0x200
        addi r4, r21, 64
        . | sw r1, [r21+32] | sw r2, [r21+36]
        . | sw r3, [r21+40] | sw r25, [r21+44]
        . | sw r4, [r21+48] | sw r17, [r21+52]
        lih i0, hi(0x80610200) | lih i1, hi(0x00116200) | lih i2, 0x00010
        movi r1, i0:lo(0x80610200) | movi r2, i1:lo(0x00116200) | movi r3, i2:0x800
        . | sw r1, [r21+64] | sw r2, [r21+68]
        . | sw r3, [r21+72] | sw r25, [r21+76]
        . | sw r8, [r21+84]

; Channel 2 reads 16 KB
        lih i0, hi(0x80620000) | lih i1, hi(0x00118000) | lih i2, 0x00014
        movi r1, i0:lo(0x80620000) | movi r2, i1:lo(0x00118000) | movi r3, i2:0
        . | sw r1, [r21+96] | sw r2, [r21+100]
        . | sw r3, [r21+104] | sw r25, [r21+108]
        . | sw r8, [r21+116]

; Start all three
        addi r10, r21, 32 | addi r11, r21, 96
        . | sw r21, [r20+8] | sw r10, [r20+0x28]
        . | sw r11, [r20+0x48]
        . | sw r9, [r20+0] | sw r9, [r20+0x20]
        . | sw r9, [r20+0x40]

; Ring D2A doorbell 0 once channel 0 has landed 2 KB and channel 1 waits on FRAME
        movi r12, 2047
landed: . | lw r13, [r20+0xc]
        bge r12, r13, landed
frame1: . | lw r13, [r20+0x24]
        andi r14, r13, 0x10
        beq r14, r25, frame1
        . | sw r9, [r22+0x48]

; The AP aborts channel 0 and reads the channels, then writes the sync word
sync:   . | lw r13, [r23+0]
        beq r13, r25, sync

; Clear FRAME of channel 1, and wait for channels 1 and 2
        . | sw r16, [r20+0x24]
idle1:  . | lw r13, [r20+0x24]
        andi r14, r13, 1
        bne r14, r25, idle1
idle2:  . | lw r13, [r20+0x44]
        andi r14, r13, 1
        bne r14, r25, idle2
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
