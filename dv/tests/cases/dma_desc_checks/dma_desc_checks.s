        .equ DMA0, 0x00204000
        .equ DESC, 0x00110000
        .equ RESULT, 0x00113000

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt

        .org 0x800
        .entry start
start:  lih i0, hi(DMA0) | lih i1, hi(DESC) | lih i2, hi(RESULT)
        movi r20, i0:lo(DMA0) | movi r21, i1:lo(DESC) | movi r7, i2:lo(RESULT)
        movi r9, 1 | movi r25, 0

; Read rows down to the DRAM base, LAST with NEXT outside the DTCM
        lih i3, hi(0x80000200)
        movi r1, i3:lo(0x80000200)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00030040)
        movi r3, i3:lo(0x00030040)
        lih i3, hi(0x0040ff00)
        movi r4, i3:lo(0x0040ff00)
        lih i3, hi(0xffffffe0)
        movi r5, i3:lo(0xffffffe0)
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait0:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait0
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read rows from 0x80000100 down below DRAM
        lih i3, hi(0x80000100)
        movi r1, i3:lo(0x80000100)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00030040)
        movi r3, i3:lo(0x00030040)
        lih i3, hi(0x0040ff00)
        movi r4, i3:lo(0x0040ff00)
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
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read rows from 0xffffff00 past the top of the address space
        lih i3, hi(0xffffff00)
        movi r1, i3:lo(0xffffff00)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00030040)
        movi r3, i3:lo(0x00030040)
        lih i3, hi(0x00400100)
        movi r4, i3:lo(0x00400100)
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
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write rows down to the DRAM base
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0x80000200)
        movi r2, i3:lo(0x80000200)
        lih i3, hi(0x00030040)
        movi r3, i3:lo(0x00030040)
        lih i3, hi(0xff000040)
        movi r4, i3:lo(0xff000040)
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
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write rows from 0x80000100 down below DRAM
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0x80000100)
        movi r2, i3:lo(0x80000100)
        lih i3, hi(0x00030040)
        movi r3, i3:lo(0x00030040)
        lih i3, hi(0xff000040)
        movi r4, i3:lo(0xff000040)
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
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write rows from 0xffffff00 past the top of the address space
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0xffffff00)
        movi r2, i3:lo(0xffffff00)
        lih i3, hi(0x00030040)
        movi r3, i3:lo(0x00030040)
        lih i3, hi(0x01000040)
        movi r4, i3:lo(0x01000040)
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
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read, not LAST, NEXT with bits 4:0 set
        lih i3, hi(0x80200400)
        movi r1, i3:lo(0x80200400)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00020040)
        movi r3, i3:lo(0x00020040)
        lih i3, hi(0x00400040)
        movi r4, i3:lo(0x00400040)
        lih i3, hi(0x00110048)
        movi r5, i3:lo(0x00110048)
        movi r6, 0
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
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write, IRQ without LAST, NEXT with bits 4:0 set
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0x80300400)
        movi r2, i3:lo(0x80300400)
        lih i3, hi(0x00020040)
        movi r3, i3:lo(0x00020040)
        lih i3, hi(0x00400040)
        movi r4, i3:lo(0x00400040)
        lih i3, hi(0x00110048)
        movi r5, i3:lo(0x00110048)
        movi r6, 1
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
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; LAST read, NEXT with bits 4:0 set and unchecked
        lih i3, hi(0x80200400)
        movi r1, i3:lo(0x80200400)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00020040)
        movi r3, i3:lo(0x00020040)
        lih i3, hi(0x00400040)
        movi r4, i3:lo(0x00400040)
        lih i3, hi(0x00110048)
        movi r5, i3:lo(0x00110048)
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait8:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait8
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16
        trap 31
