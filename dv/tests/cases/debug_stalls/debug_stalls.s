; Written by check.py in this folder (python3 check.py > debug_stalls.s)
        .org 0
        .entry start
start:  j main
        .org 0x400
halt:   j halt
        .org 0x800
main:   lih i0, hi(0x00101000)
        movi r1, i0:lo(0x00101000) | movi r2, 0x123 | movi r6, -7
        movi r7, 0x4d | movi r8, 0x55 | movi r12, 0x234
        movi r13, -0x321 | movi r14, 0x7ff | movi r10, 0
        movi r16, 0 | movi r11, 0 | movi r5, 0
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x10]
        add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | . | lw r3, [r1+0x18]
        . | . | add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | ld r20, [r1+0x28]
        . | sub r4, r21, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        mul r5, r6, r7
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | . | mfc r5, lc0
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        add r4, r10, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmul r11, r6, r7, r8, 3
        xor r4, r11, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        addi r15, r2, 1
        add r4, r10, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        dmac r16, r12, r10, 15
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        dmac r10, r12, r14, 15
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x30]
        addi r15, r2, 1
        add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        mul r5, r6, r7
        addi r15, r2, 1
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r5, r2, 3
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x240]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x204]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | ld r20, [r1+0x300] | ld r18, [r1+0x380]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x208]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lhu r3, [r1+0x218] | lbu r17, [r1+0x220]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x10]
        add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | . | lw r3, [r1+0x18]
        . | . | add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | ld r20, [r1+0x28]
        . | sub r4, r21, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        mul r5, r6, r7
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | . | mfc r5, lc0
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        add r4, r10, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmul r11, r6, r7, r8, 3
        xor r4, r11, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        addi r15, r2, 1
        add r4, r10, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        dmac r16, r12, r10, 15
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        dmac r10, r12, r14, 15
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x30]
        addi r15, r2, 1
        add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        mul r5, r6, r7
        addi r15, r2, 1
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r5, r2, 3
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x240]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x204]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | ld r20, [r1+0x300] | ld r18, [r1+0x380]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x208]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lhu r3, [r1+0x218] | lbu r17, [r1+0x220]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x10]
        add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | . | lw r3, [r1+0x18]
        . | . | add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | ld r20, [r1+0x28]
        . | sub r4, r21, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        mul r5, r6, r7
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | . | mfc r5, lc0
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        add r4, r10, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmul r11, r6, r7, r8, 3
        xor r4, r11, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        addi r15, r2, 1
        add r4, r10, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        dmac r16, r12, r10, 15
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        dmac r10, r12, r14, 15
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x30]
        addi r15, r2, 1
        add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        mul r5, r6, r7
        addi r15, r2, 1
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r5, r2, 3
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x240]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x204]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | ld r20, [r1+0x300] | ld r18, [r1+0x380]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x208]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lhu r3, [r1+0x218] | lbu r17, [r1+0x220]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x10]
        add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | . | lw r3, [r1+0x18]
        . | . | add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | ld r20, [r1+0x28]
        . | sub r4, r21, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        mul r5, r6, r7
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | . | mfc r5, lc0
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        add r4, r10, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmul r11, r6, r7, r8, 3
        xor r4, r11, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        addi r15, r2, 1
        add r4, r10, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        dmac r16, r12, r10, 15
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        dmac r10, r12, r14, 15
        dmac r10, r12, r14, 15
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x30]
        addi r15, r2, 1
        add r4, r3, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        mul r5, r6, r7
        addi r15, r2, 1
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r5, r2, 3
        add r4, r5, r2
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x240]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x204]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | ld r20, [r1+0x300] | ld r18, [r1+0x380]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lw r3, [r1+0x200] | lw r17, [r1+0x208]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        . | lhu r3, [r1+0x218] | lbu r17, [r1+0x220]
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        addi r30, r30, 1 | addi r29, r29, 1
        trap 31
