        .equ LOG, 0x00101000
        .org 0
        .entry start
start:  j main

; Trap handler: log CAUSE and FADDR, resume at r26 as supervisor
        .org 0x400
trap:
        mfc r28, cause
        . | sw r28, [r30+0] | mfc r29, faddr
        . | sw r29, [r30+4]
        addi r30, r30, 8
        mtc tstatus, r0
        mtc epc, r26
        rte

        .org 0x1000
main:
        lih i0, hi(LOG)
        movi r30, i0:lo(LOG) | movi r1, 0x5a

; With no region enabled, supervisor fetches, loads and stores go on
        . | sw r1, [r30+0x100]
        . | lw r2, [r30+0x100]
        . | sw r2, [r30+0x104]

; and the first user bundle traps on its fetch
        lih i3, hi(back)
        movi r26, i3:lo(back)
        lih i3, hi(user)
        movi r2, i3:lo(user)
        mtc epc, r2
        movi r2, 2
        mtc tstatus, r2
        rte

back:   trap 31

        .org 0x2000
user:   . | lw r3, [r30+0x100]
        trap 31
