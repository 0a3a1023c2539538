        .equ IRQC, 0x00201000
        .equ RESULT, 0x00113200
        .org 0
        .entry start
start:  j main

        .org 0x9c0
        j self_clear
        .org 0x9d0
        j raise_other

; The trap handler logs CAUSE and FADDR, returns in supervisor mode with IE clear
; and resumes at r26. Trap 31 stays here.
        .org 0xc00
        mfc r10, cause
        mfc r11, faddr
        lih i3, 0x00001
        movi r12, i3:0xf0e
        beq r10, r12, halt
        . | sw r10, [r6+0] | sw r11, [r6+4]
        addi r6, r6, 8
        mtc tstatus, r25
        mtc epc, r26
        rte
halt:   j halt

        .org 0x1000
; Source 28 raises itself again, clears the new event and returns at once
self_clear:
        addi r1, r1, 1 | lih i0, 0x10000
        movi r10, i0:0
        . | sw r10, [r27+0x008]
        . | sw r10, [r27+0x000]
        reti

; Source 29 raises the more urgent 28 and returns at once, so 28 can arrive while RETI waits
raise_other:
        addi r2, r2, 1 | lih i1, 0x10000
        movi r11, i1:0
        . | sw r11, [r27+0x008]
        reti

        .org 0x2000
main:
        movi r29, zx:0x800
        mtc vbase, r29
        lih i0, hi(IRQC) | lih i1, hi(RESULT)
        movi r27, i0:lo(IRQC) | movi r7, i1:lo(RESULT)
        movi r1, 0 | movi r2, 0 | movi r25, 0
        addi r6, r7, 16

; RETI with no running level
        lih i3, hi(after_stray)
        movi r26, i3:lo(after_stray)
stray:  reti
after_stray:

; RETI in user mode
        lih i3, hi(after_user)
        movi r26, i3:lo(after_user)
        movi r29, 2
        mtc status, r29
user:   reti
after_user:

; RETI behind a slot 1 fault
        lih i3, hi(after_fault)
        movi r26, i3:lo(after_fault)
fault:  . | lw r12, [r25+0] | reti
after_fault:

; Source 28 raised three times, each taken once, then 29 once
        lih i3, 0x30000
        movi r29, i3:0
        . | sw r29, [r27+0x010]
        lih i3, 0x00100
        movi r29, i3:0
        . | sw r29, [r27+0x02c]
        . | lw r28, [r27+0x010]
        movi r29, 1 | movi r9, 3
        mtc status, r29
        lih i3, 0x10000
        movi r29, i3:0
raise:  . | sw r29, [r27+0x008]
        . | lw r28, [r27+0x000]
        addi r9, r9, -1
        bne r9, r25, raise
        lih i3, 0x20000
        movi r29, i3:0
        . | sw r29, [r27+0x008]
        . | lw r28, [r27+0x000]
        nop
        nop
        nop
        nop
        . | lw r28, [r27+0x000]
        mtc status, r25
        . | sw r1, [r7+0] | sw r28, [r7+4]
        . | sw r2, [r7+8]
        trap 31
