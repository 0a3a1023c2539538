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

; Read, last row from 0xffffffc0 past the top
        lih i3, hi(0xffffff40)
        movi r1, i3:lo(0xffffff40)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00020080)
        movi r3, i3:lo(0x00020080)
        lih i3, hi(0x00800080)
        movi r4, i3:lo(0x00800080)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait9:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait9
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read, one row from 0xfffffff0 past the top
        lih i3, hi(0xfffffff0)
        movi r1, i3:lo(0xfffffff0)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00010020)
        movi r3, i3:lo(0x00010020)
        lih i3, hi(0x00200020)
        movi r4, i3:lo(0x00200020)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait10:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait10
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write, last row from 0xffffffc0 past the top
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0xffffff40)
        movi r2, i3:lo(0xffffff40)
        lih i3, hi(0x00020080)
        movi r3, i3:lo(0x00020080)
        lih i3, hi(0x00800080)
        movi r4, i3:lo(0x00800080)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait11:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait11
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write, one row from 0xfffffff0 past the top
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0xfffffff0)
        movi r2, i3:lo(0xfffffff0)
        lih i3, hi(0x00010020)
        movi r3, i3:lo(0x00010020)
        lih i3, hi(0x00200020)
        movi r4, i3:lo(0x00200020)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait12:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait12
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read, last row ending at 0xffffffff
        lih i3, hi(0xffffff00)
        movi r1, i3:lo(0xffffff00)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00020080)
        movi r3, i3:lo(0x00020080)
        lih i3, hi(0x00800080)
        movi r4, i3:lo(0x00800080)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait13:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait13
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write, last row ending at 0xffffffff
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0xffffff00)
        movi r2, i3:lo(0xffffff00)
        lih i3, hi(0x00020080)
        movi r3, i3:lo(0x00020080)
        lih i3, hi(0x00800080)
        movi r4, i3:lo(0x00800080)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait14:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait14
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read, stride -0x8000, row 65534 at 0x7ffffff0
        lih i3, hi(0xfffefff0)
        movi r1, i3:lo(0xfffefff0)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0xffff0010)
        movi r3, i3:lo(0xffff0010)
        lih i3, hi(0x00008000)
        movi r4, i3:lo(0x00008000)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait15:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait15
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write, stride -0x8000, row 65534 at 0x7ffffff0
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0xfffefff0)
        movi r2, i3:lo(0xfffefff0)
        lih i3, hi(0xffff0010)
        movi r3, i3:lo(0xffff0010)
        lih i3, hi(0x80000000)
        movi r4, i3:lo(0x80000000)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait16:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait16
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read, stride -0x8000, row 255 at 0x7ffffff0
        lih i3, hi(0x807f7ff0)
        movi r1, i3:lo(0x807f7ff0)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x01000010)
        movi r3, i3:lo(0x01000010)
        lih i3, hi(0x00108000)
        movi r4, i3:lo(0x00108000)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait17:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait17
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read, stride -0x8000, row 255 at 0x80000000
        lih i3, hi(0x807f8000)
        movi r1, i3:lo(0x807f8000)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x01000010)
        movi r3, i3:lo(0x01000010)
        lih i3, hi(0x00108000)
        movi r4, i3:lo(0x00108000)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait18:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait18
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write, stride -0x8000, row 255 at 0x80000000
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0x807f8000)
        movi r2, i3:lo(0x807f8000)
        lih i3, hi(0x01000010)
        movi r3, i3:lo(0x01000010)
        lih i3, hi(0x80000000)
        movi r4, i3:lo(0x80000000)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait19:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait19
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read, stride 0x7ff0, row 65534 at 0x100000000
        lih i3, hi(0x8010ffe0)
        movi r1, i3:lo(0x8010ffe0)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0xffff0010)
        movi r3, i3:lo(0xffff0010)
        lih i3, hi(0x00007ff0)
        movi r4, i3:lo(0x00007ff0)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait20:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait20
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write, stride 0x7ff0, row 65534 at 0x100000000
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0x8010ffe0)
        movi r2, i3:lo(0x8010ffe0)
        lih i3, hi(0xffff0010)
        movi r3, i3:lo(0xffff0010)
        lih i3, hi(0x7ff00000)
        movi r4, i3:lo(0x7ff00000)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait21:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait21
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read, stride 0x7ff0, row 65534 from 0xfffffff0 past the top
        lih i3, hi(0x8010ffd0)
        movi r1, i3:lo(0x8010ffd0)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0xffff0020)
        movi r3, i3:lo(0xffff0020)
        lih i3, hi(0x00007ff0)
        movi r4, i3:lo(0x00007ff0)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait22:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait22
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read, stride 0x7ff0, row 255 at 0x100000000
        lih i3, hi(0xff808ff0)
        movi r1, i3:lo(0xff808ff0)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x01000010)
        movi r3, i3:lo(0x01000010)
        lih i3, hi(0x00107ff0)
        movi r4, i3:lo(0x00107ff0)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait23:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait23
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read, stride 0x7ff0, row 255 at 0xfffffff0
        lih i3, hi(0xff808fe0)
        movi r1, i3:lo(0xff808fe0)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x01000010)
        movi r3, i3:lo(0x01000010)
        lih i3, hi(0x00107ff0)
        movi r4, i3:lo(0x00107ff0)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait24:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait24
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write, stride 0x7ff0, row 255 at 0xfffffff0
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0xff808fe0)
        movi r2, i3:lo(0xff808fe0)
        lih i3, hi(0x01000010)
        movi r3, i3:lo(0x01000010)
        lih i3, hi(0x7ff00000)
        movi r4, i3:lo(0x7ff00000)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait25:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait25
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Read, one row at 0xffffff00, stride 0x7ff0
        lih i3, hi(0xffffff00)
        movi r1, i3:lo(0xffffff00)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00010100)
        movi r3, i3:lo(0x00010100)
        lih i3, hi(0x00007ff0)
        movi r4, i3:lo(0x00007ff0)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait26:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait26
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; Write, one row at 0x80000000, stride -0x8000
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0x80000000)
        movi r2, i3:lo(0x80000000)
        lih i3, hi(0x00010100)
        movi r3, i3:lo(0x00010100)
        lih i3, hi(0x80000000)
        movi r4, i3:lo(0x80000000)
        movi r5, 0
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait27:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait27
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; ROWS 0, not LAST, NEXT bits 4:0 set
        lih i3, hi(0x80000400)
        movi r1, i3:lo(0x80000400)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        movi r3, 64
        lih i3, hi(0x00400100)
        movi r4, i3:lo(0x00400100)
        lih i3, hi(0x00110048)
        movi r5, i3:lo(0x00110048)
        movi r6, 0
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait28:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait28
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; ROW_BYTES 0, not LAST, NEXT bits 4:0 set
        lih i3, hi(0x80000400)
        movi r1, i3:lo(0x80000400)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00030000)
        movi r3, i3:lo(0x00030000)
        lih i3, hi(0x00400100)
        movi r4, i3:lo(0x00400100)
        lih i3, hi(0x00110048)
        movi r5, i3:lo(0x00110048)
        movi r6, 0
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait29:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait29
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; LAST, ROWS 0, SRC bits 3:0 set
        lih i3, hi(0x80000408)
        movi r1, i3:lo(0x80000408)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        movi r3, 64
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
wait30:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait30
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; LAST, ROWS 0, bad direction, every field but NEXT out of range, NEXT 0xffffffff
        lih i3, hi(0x90000008)
        movi r1, i3:lo(0x90000008)
        lih i3, hi(0xa0000004)
        movi r2, i3:lo(0xa0000004)
        movi r3, 24
        lih i3, hi(0xfffd0007)
        movi r4, i3:lo(0xfffd0007)
        lih i3, hi(0xffffffff)
        movi r5, i3:lo(0xffffffff)
        movi r6, 2
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait31:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait31
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16

; ROW_BYTES 0 with DST bits 3:0 set, then a LAST read
        lih i3, hi(0x00111000)
        movi r1, i3:lo(0x00111000)
        lih i3, hi(0x80000404)
        movi r2, i3:lo(0x80000404)
        lih i3, hi(0x00020000)
        movi r3, i3:lo(0x00020000)
        lih i3, hi(0x01000040)
        movi r4, i3:lo(0x01000040)
        lih i3, hi(0x00110020)
        movi r5, i3:lo(0x00110020)
        movi r6, 0
        . | sw r1, [r21+0] | sw r2, [r21+4]
        . | sw r3, [r21+8] | sw r4, [r21+12]
        . | sw r5, [r21+16] | sw r6, [r21+20]
        lih i3, hi(0x80000800)
        movi r1, i3:lo(0x80000800)
        lih i3, hi(0x00112000)
        movi r2, i3:lo(0x00112000)
        lih i3, hi(0x00020040)
        movi r3, i3:lo(0x00020040)
        lih i3, hi(0x00400100)
        movi r4, i3:lo(0x00400100)
        movi r5, 19
        movi r6, 2
        . | sw r1, [r21+32] | sw r2, [r21+36]
        . | sw r3, [r21+40] | sw r4, [r21+44]
        . | sw r5, [r21+48] | sw r6, [r21+52]
        addi r8, r21, 0
        . | sw r8, [r20+8]
        . | sw r9, [r20+0]
wait32:  . | lw r10, [r20+4]
        andi r11, r10, 1
        bne r11, r25, wait32
        . | lw r12, [r20+16]
        . | lw r13, [r20+12]
        . | lw r14, [r20+8]
        . | sw r10, [r7+0] | sw r12, [r7+4]
        . | sw r13, [r7+8] | sw r14, [r7+12]
        addi r7, r7, 16
        trap 31
