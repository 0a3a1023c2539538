#refused 0x80040000 0x800403ff
        .equ REFUSED, 0x80040000
        .equ MPU, 0x00202000
        .equ CREG, 0x00200000
        .equ DATA, 0x00101000
        .equ GUARD, 0x00102000
        .equ LOG, 0x00101f00
        .org 0
        .entry start
start:  j main

# Trap handler logs CAUSE and FADDR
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
        lih i3, hi(MPU)
        movi r20, i3:lo(MPU)
        lih i3, hi(CREG)
        movi r21, i3:lo(CREG)
        lih i3, hi(LOG)
        movi r30, i3:lo(LOG)
        lih i3, hi(DATA)
        movi r22, i3:lo(DATA)
        movi r25, 0

# Set 1 refuses user access to 1 KB of DRAM and one DTCM granule
        lih i3, hi(0xffffffe0)
        movi r2, i3:lo(0xffffffe0)
        movi r3, 0x177
        . | sw r25, [r20+0x200] | sw r2, [r20+0x204]
        . | sw r3, [r20+0x208]
        lih i3, hi(REFUSED)
        movi r2, i3:lo(REFUSED)
        movi r4, i3:lo(REFUSED + 0x3e0)
        movi r3, 0x107
        . | sw r2, [r20+0x210] | sw r4, [r20+0x214]
        . | sw r3, [r20+0x218]
        lih i3, hi(GUARD)
        movi r2, i3:lo(GUARD)
        movi r3, 0x103
        . | sw r2, [r20+0x220] | sw r2, [r20+0x224]
        . | sw r3, [r20+0x228]
        . | lw r5, [r20+0x228]

# Ask the AP for set 1
        movi r7, 1
        . | sw r7, [r21+0x048]
wait_set:
        . | lw r5, [r20+0x000]
        . | . | beq r5, r25, wait_set

# Enter user code with IE clear
        lih i3, hi(user)
        movi r2, i3:lo(user)
        mtc epc, r2
        movi r2, 2
        mtc tstatus, r2
        rte

        .org 0x3000
user:
# Jump and call into refused lines
        lih i3, hi(f1)
        movi r26, i3:lo(f1)
        lih i3, hi(far_a)
        movi r2, i3:lo(far_a)
        . | . | jr r2
f1:
        lih i3, hi(f2)
        movi r26, i3:lo(f2)
        lih i3, hi(far_b)
        movi r2, i3:lo(far_b)
        . | . | callr r2
f2:

# The hop bundle traps in slot 1 after EX1 has taken its JR, so the refused target is
# fetched on a wrong path and enters the BTB
        lih i3, hi(f3)
        movi r26, i3:lo(f3)
        lih i3, hi(far_c)
        movi r3, i3:lo(far_c)
        lih i3, hi(GUARD)
        movi r27, i3:lo(GUARD)
        j hop
f3:

# Same JR, predicted into the refused line
        lih i3, hi(f4)
        movi r26, i3:lo(f4)
        movi r3, i3:lo(f4)
        lih i3, hi(DATA)
        movi r27, i3:lo(DATA)
        j hop
f4:
        lih i3, hi(done)
        movi r26, i3:lo(done)
        trap 31
done:   j done

        .org 0x3200
hop:
        . | lw r4, [r27+0] | jr r3

# Refused code
        .org 0x80040000
far_a:  trap 30
        .org 0x80040134
far_b:  trap 30
        .org 0x80040200
far_c:  trap 30
