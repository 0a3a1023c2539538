        .equ LOG, 0x00101000
        .equ REGS, 0x00200000
        .org 0
        .entry start
start:  j main

; Trap handler: log CAUSE and FADDR, resume at r26 in the mode of the trapped bundle
        .org 0x400
trap:
        mfc r28, cause
        . | sw r28, [r30+0] | mfc r29, faddr
        . | sw r29, [r30+4]
        addi r30, r30, 8
        mtc epc, r26
        rte

        .org 0x1000
main:
        lih i0, hi(LOG) | lih i1, hi(REGS)
        movi r30, i0:lo(LOG) | movi r21, i1:lo(REGS)

; A reserved offset from supervisor code, loaded and stored
        lih i3, hi(s1)
        movi r26, i3:lo(s1)
        . | lw r1, [r21+0x100]
s1:
        lih i3, hi(s2)
        movi r26, i3:lo(s2)
        . | sw r1, [r21+0x100]
s2:

; Enter user code with IE clear
        lih i3, hi(user)
        movi r2, i3:lo(user)
        mtc epc, r2
        movi r2, 2
        mtc tstatus, r2
        rte

        .org 0x2000
user:
        lih i3, hi(u1)
        movi r26, i3:lo(u1)
        . | lw r1, [r21+0x004]
u1:
        lih i3, hi(u2)
        movi r26, i3:lo(u2)
        . | sw r1, [r21+0x044]
u2:
        lih i3, hi(u3)
        movi r26, i3:lo(u3)
        . | lw r1, [r21+0x100]
u3:
        lih i3, hi(u4)
        movi r26, i3:lo(u4)
        . | lh r1, [r21+0x004]
u4:
        lih i3, hi(spin)
        movi r26, i3:lo(spin)
        trap 31

; The end trap resumes here
spin:   j spin
