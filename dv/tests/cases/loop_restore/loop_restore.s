        .org 0
        .entry start
start:  movi r1, 0 | movi r2, 0 | movi r20, 0
        movi r5, 3 | movi r6, 0 | movi r8, 0

; Loop A leaves its body on the third pass
        loop0 10, a_end
a_top:  addi r1, r1, 1 | xor r9, r9, r1
        seq r3, r1, r5 | . | bne r3, r20, divert
a_resume:
        addi r2, r2, 10
a_end:
        j done

; Loop B runs in between, then loop A's registers are put back
divert: mfc r10, ls0
        mfc r11, le0
        mfc r12, lc0
        loop0 4, b_end
        addi r6, r6, 100 | xor r7, r7, r6
        addi r8, r8, 1
b_end:
        mtc ls0, r10
        mtc le0, r11
        mtc lc0, r12
        j a_resume

done:   mfc r13, lc0
        trap 31

        .org 0x400
halt:   j halt
