        .equ DCACHE, 0x00203800
        .equ RESULT, 0x00101000
        .equ LOAD_LINE, 0x80030000
        .equ STORE_LINE, 0x80030400
        .equ WB_LINE, 0x80030800
        .equ SPREAD, 0x80038000
        .org 0
        .entry start
start:  lih i0, hi(DCACHE) | lih i1, hi(RESULT) | movi r5, 0
        movi r20, i0:lo(DCACHE) | movi r24, i1:lo(RESULT) | movi r11, 0x77
        lih i0, hi(LOAD_LINE) | lih i1, hi(STORE_LINE) | lih i2, hi(WB_LINE)
        movi r1, i0:lo(LOAD_LINE) | movi r2, i1:lo(STORE_LINE) | movi r3, i2:lo(WB_LINE)
        lih i0, hi(WB_LINE + 0x2000) | lih i1, hi(WB_LINE + 0x4000) | movi r15, 1
        movi r6, i0:lo(WB_LINE + 0x2000) | movi r7, i1:lo(WB_LINE + 0x4000) | movi r26, after_load

; A load whose fill fails traps with LOAD_BUS, and the same load then reads DRAM
        . | lw r10, [r1+8]
after_load:
        . | lw r10, [r1+8] | lw r9, [r1+56]

; A store miss whose fill fails is reported in DC_ERR and dropped
        . | sw r11, [r2+4]
wait_store:
        . | lw r12, [r20+0x10]
        andi r12, r12, 1
        beq r12, r5, wait_store
        . | lw r13, [r20+0x14] | lw r12, [r20+0x10]
        sub r14, r13, r2
        . | sw r14, [r24+0] | sw r12, [r24+4]
        . | sw r15, [r20+0x10]
        . | lw r16, [r2+4]

; A dirty victim whose write-back fails is reported with WB set. The load of
; another word waits until the dirty line is in, so the two lines after it evict it.
        . | sw r11, [r3+0]
        . | lw r19, [r3+8]
        . | lw r17, [r6+0]
        . | lw r18, [r7+0]
wait_wb:
        . | lw r12, [r20+0x10]
        andi r12, r12, 1
        beq r12, r5, wait_wb
        . | lw r13, [r20+0x14] | lw r12, [r20+0x10]
        sub r14, r13, r3
        . | sw r14, [r24+8] | sw r12, [r24+12]
        . | sw r15, [r20+0x10]

; Every MSHR is free again: store misses to eight lines keep four fills in flight
        lih i0, hi(SPREAD)
        movi r8, i0:lo(SPREAD) | movi r9, 0x40 | movi r4, 0
        mtc ag0.base, r8
        mtc ag0.len, r4
        mtc ag0.strd, r9
        mtc ag0.idx, r4
        loop0 8, spread_end
        addi r11, r11, 1 | sw r11, ag0
spread_end:
        . | lw r21, [r8+0] | lw r22, [r8+0x1c0]
        . | lw r23, [r8+0x200] | lw r19, [r8+0x240]

; Clean the whole test area, so DRAM can be compared
        lih i0, hi(0x8003ffff)
        movi r9, i0:lo(0x8003ffff) | movi r4, 1 | movi r13, 0
        . | sw r1, [r20+0] | sw r9, [r20+4]
        . | sw r4, [r20+8]
clean:  . | lw r12, [r20+0xc]
        andi r12, r12, 1
        bne r12, r5, clean
        movi r26, halt
        trap 31

; Trap vector: record cause and address by cause code, then go on at r26
        .org 0x400
handler:
        mfc r28, cause
        mfc r29, faddr
        andi r27, r28, 31
        slli r27, r27, 3
        add r27, r27, r24
        . | sw r28, [r27+0x80] | sw r29, [r27+0x84]
        mtc epc, r26
        rte
halt:   j halt
