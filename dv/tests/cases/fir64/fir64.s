        .equ X_BASE, 0x100000
        .equ COEF_BASE, 0x110000
        .equ Y_BASE, 0x118000

        .org 0
        .entry start
start:  lih i0, 0x00100 | lih i1, 0x00110 | lih i2, 0x00118
        movi r16, i0:0 | movi r17, i1:0 | movi r18, i2:0
        movi r19, 256 | movi r20, 0

; Prologue: first three sample pairs and the first coefficient pair
kernel: movi r8, 0 | ld r0, [r16+0] | ld r12, [r17+0]
        movi r9, 0 | ld r2, [r16+8] | ld r4, [r16+16]
        movi r10, 0 | movi r11, 0 | addi r19, r19, -1

; Step i: r8 += S(i).B, r10 += S(i+1).B, r9 += S(i+1).A, r11 += S(i+2).A
        dmac r8, r0, r13, 15 | dmac r10, r2, r13, 15 | ld r14, [r17+8]
        dmac r9, r2, r12, 15 | dmac r11, r4, r12, 15 | ld r6, [r16+24]
        dmac r8, r2, r15, 15 | dmac r10, r4, r15, 15 | ld r12, [r17+16]
        dmac r9, r4, r14, 15 | dmac r11, r6, r14, 15 | ld r0, [r16+32]
        dmac r8, r4, r13, 15 | dmac r10, r6, r13, 15 | ld r14, [r17+24]
        dmac r9, r6, r12, 15 | dmac r11, r0, r12, 15 | ld r2, [r16+40]
        dmac r8, r6, r15, 15 | dmac r10, r0, r15, 15 | ld r12, [r17+32]
        dmac r9, r0, r14, 15 | dmac r11, r2, r14, 15 | ld r4, [r16+48]
        dmac r8, r0, r13, 15 | dmac r10, r2, r13, 15 | ld r14, [r17+40]
        dmac r9, r2, r12, 15 | dmac r11, r4, r12, 15 | ld r6, [r16+56]
        dmac r8, r2, r15, 15 | dmac r10, r4, r15, 15 | ld r12, [r17+48]
        dmac r9, r4, r14, 15 | dmac r11, r6, r14, 15 | ld r0, [r16+64]
        dmac r8, r4, r13, 15 | dmac r10, r6, r13, 15 | ld r14, [r17+56]
        dmac r9, r6, r12, 15 | dmac r11, r0, r12, 15 | ld r2, [r16+72]
        dmac r8, r6, r15, 15 | dmac r10, r0, r15, 15 | ld r12, [r17+64]
        dmac r9, r0, r14, 15 | dmac r11, r2, r14, 15 | ld r4, [r16+80]
        dmac r8, r0, r13, 15 | dmac r10, r2, r13, 15 | ld r14, [r17+72]
        dmac r9, r2, r12, 15 | dmac r11, r4, r12, 15 | ld r6, [r16+88]
        dmac r8, r2, r15, 15 | dmac r10, r4, r15, 15 | ld r12, [r17+80]
        dmac r9, r4, r14, 15 | dmac r11, r6, r14, 15 | ld r0, [r16+96]
        dmac r8, r4, r13, 15 | dmac r10, r6, r13, 15 | ld r14, [r17+88]
        dmac r9, r6, r12, 15 | dmac r11, r0, r12, 15 | ld r2, [r16+104]
        dmac r8, r6, r15, 15 | dmac r10, r0, r15, 15 | ld r12, [r17+96]
        dmac r9, r0, r14, 15 | dmac r11, r2, r14, 15 | ld r4, [r16+112]
        dmac r8, r0, r13, 15 | dmac r10, r2, r13, 15 | ld r14, [r17+104]
        dmac r9, r2, r12, 15 | dmac r11, r4, r12, 15 | ld r6, [r16+120]
        dmac r8, r2, r15, 15 | dmac r10, r4, r15, 15 | ld r12, [r17+112]
        dmac r9, r4, r14, 15 | dmac r11, r6, r14, 15 | ld r0, [r16+128]
        dmac r8, r4, r13, 15 | dmac r10, r6, r13, 15 | ld r14, [r17+120]
        dmac r9, r6, r12, 15 | dmac r11, r0, r12, 15 | ld r2, [r16+136]
        dmac r8, r6, r15, 15 | dmac r10, r0, r15, 15 | ld r12, [r17+128]
        dmac r9, r0, r14, 15 | dmac r11, r2, r14, 15 | ld r4, [r16+144]
        dmac r8, r0, r13, 15 | dmac r10, r2, r13, 15 | ld r14, [r17+136]
        dmac r9, r2, r12, 15 | dmac r11, r4, r12, 15 | ld r6, [r16+152]
        dmac r8, r2, r15, 15 | dmac r10, r4, r15, 15 | ld r12, [r17+144]
        dmac r9, r4, r14, 15 | dmac r11, r6, r14, 15 | ld r0, [r16+160]
        dmac r8, r4, r13, 15 | dmac r10, r6, r13, 15 | ld r14, [r17+152]
        dmac r9, r6, r12, 15 | dmac r11, r0, r12, 15 | ld r2, [r16+168]
        dmac r8, r6, r15, 15 | dmac r10, r0, r15, 15 | ld r12, [r17+160]
        dmac r9, r0, r14, 15 | dmac r11, r2, r14, 15 | ld r4, [r16+176]
        dmac r8, r0, r13, 15 | dmac r10, r2, r13, 15 | ld r14, [r17+168]
        dmac r9, r2, r12, 15 | dmac r11, r4, r12, 15 | ld r6, [r16+184]
        dmac r8, r2, r15, 15 | dmac r10, r4, r15, 15 | ld r12, [r17+176]
        dmac r9, r4, r14, 15 | dmac r11, r6, r14, 15 | ld r0, [r16+192]
        dmac r8, r4, r13, 15 | dmac r10, r6, r13, 15 | ld r14, [r17+184]
        dmac r9, r6, r12, 15 | dmac r11, r0, r12, 15 | ld r2, [r16+200]
        dmac r8, r6, r15, 15 | dmac r10, r0, r15, 15 | ld r12, [r17+192]
        dmac r9, r0, r14, 15 | dmac r11, r2, r14, 15 | ld r4, [r16+208]
        dmac r8, r0, r13, 15 | dmac r10, r2, r13, 15 | ld r14, [r17+200]
        dmac r9, r2, r12, 15 | dmac r11, r4, r12, 15 | ld r6, [r16+216]
        dmac r8, r2, r15, 15 | dmac r10, r4, r15, 15 | ld r12, [r17+208]
        dmac r9, r4, r14, 15 | dmac r11, r6, r14, 15 | ld r0, [r16+224]
        dmac r8, r4, r13, 15 | dmac r10, r6, r13, 15 | ld r14, [r17+216]
        dmac r9, r6, r12, 15 | dmac r11, r0, r12, 15 | ld r2, [r16+232]
        dmac r8, r6, r15, 15 | dmac r10, r0, r15, 15 | ld r12, [r17+224]
        dmac r9, r0, r14, 15 | dmac r11, r2, r14, 15 | ld r4, [r16+240]
        dmac r8, r0, r13, 15 | dmac r10, r2, r13, 15 | ld r14, [r17+232]
        dmac r9, r2, r12, 15 | dmac r11, r4, r12, 15 | ld r6, [r16+248]
        dmac r8, r2, r15, 15 | dmac r10, r4, r15, 15 | ld r12, [r17+240]
        dmac r9, r4, r14, 15 | dmac r11, r6, r14, 15 | ld r0, [r16+256]
        dmac r8, r4, r13, 15 | dmac r10, r6, r13, 15 | ld r14, [r17+248]
        dmac r9, r6, r12, 15 | dmac r11, r0, r12, 15 | ld r2, [r16+264]
        dmac r8, r6, r15, 15 | dmac r10, r0, r15, 15 | ld r12, [r17+256]
        dmac r9, r0, r14, 15 | dmac r11, r2, r14, 15 | ld r4, [r16+272]
        dmac r8, r0, r13, 15 | dmac r10, r2, r13, 15 | addi r16, r16, 16
        dmac r9, r2, r12, 15 | dmac r11, r4, r12, 15

; Epilogue: the DMAC results are three bundles away
        addi r18, r18, 16
        . | . | sd r10, [r18-8]
kernel_end:
        sd r8, [r18-16] | bne r19, r20, kernel

        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
