        .org 0
        .entry start
start:  movi r1, 0 | movi r2, 0 | movi r3, 7

        loop0 5, l0_end
        addi r1, r1, 1
l0_end:
        loop0 r3, l1_end
        addi r1, r1, 2 | addi r2, r2, 1
        add r4, r1, r2
        addi r2, r2, 3
l1_end:
        movi r5, 0
        loop0 r5, l2_end
        addi r1, r1, 1000
l2_end:
        loop1 4, outer_end
        addi r6, r6, 1
        loop0 3, inner_end
        addi r7, r7, 1 | add r8, r7, r6
inner_end:
        addi r9, r9, 1
outer_end:
        mfc r10, lc0
        mfc r11, lc1
        mfc r12, le1
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
