        .org 0
        .entry start
start:  lih i0, 0xabcde | lih i1, 0x00001 | lih i2, 0xfffff
        lih i3, 0x80000
        movi r1, i0:0xfff | addi r2, r1, i1:0x001 | ori r3, r1, i2:0x000
        mfi r4, i0
        mfi r5, i3
        movi r6, -1
        mti i1, r6
        movi r8, i1:0x123 | mfi r7, i1
        lih i0, 0x12345 | addi r9, r1, i0:0x000
        addi r10, r1, i0:0x000

; Writable control registers, with bits shown as zero dropped
        movi r11, -1
        mtc vbase, r11
        mfc r12, vbase
        mtc epc, r11
        mfc r13, epc
        mtc faddr, r11
        mfc r14, faddr
        mtc agbrev, r11
        mfc r15, agbrev
        mtc tstatus, r11
        mfc r16, tstatus
        mfc r17, ilevel
        mfc r18, cause
        movi r11, 0
        mtc vbase, r11
        mtc agbrev, r11
        mtc ag5.base, r1
        mtc ag5.len, r2
        mtc ag5.strd, r3
        mtc ag5.idx, r6
        mfc r19, ag5.base
        mfc r20, ag5.len
        mfc r21, ag5.strd
        mfc r22, ag5.idx
        isync
        mfc r23, status
        trap 31

; Trap vector: spin once the program has ended
        .org 0x400
halt:   j halt
