#refused 0x80040000 0x800403ff
        .equ REFUSED, 0x80040000
        .equ ALLOWED, 0x80010000
        .equ MPU, 0x00202000
        .equ CREG, 0x00200000
        .equ DATA, 0x00101000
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
        movi r25, 0 | movi r1, 0x5a

# Set 1 refuses user access to 1 KB of DRAM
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
        . | lw r5, [r20+0x218]

# Ask the AP for set 1
        movi r7, 1
        . | sw r7, [r21+0x048]
wait_set:
        . | lw r5, [r20+0x000]
        . | . | beq r5, r25, wait_set

# Enter user code with IE clear
        lih i3, hi(REFUSED)
        movi r23, i3:lo(REFUSED)
        lih i3, hi(ALLOWED)
        movi r24, i3:lo(ALLOWED)
        lih i3, hi(user)
        movi r2, i3:lo(user)
        mtc epc, r2
        movi r2, 2
        mtc tstatus, r2
        rte

        .org 0x3000
user:
# Refused load in each slot
        lih i3, hi(u1)
        movi r26, i3:lo(u1)
        . | lw r4, [r23+0x000]
u1:
        lih i3, hi(u2)
        movi r26, i3:lo(u2)
        . | . | lw r5, [r23+0x048]
u2:
        lih i3, hi(u3)
        movi r26, i3:lo(u3)
        . | lw r6, [r22+0x000] | ld r8, [r23+0x088]
u3:

# Refused beside an allowed miss
        lih i3, hi(u4)
        movi r26, i3:lo(u4)
        . | lw r9, [r23+0x0c4] | lw r10, [r24+0x000]
u4:
        lih i3, hi(u5)
        movi r26, i3:lo(u5)
        . | lw r11, [r24+0x100] | lbu r12, [r23+0x107]
u5:

# Both slots, then a store
        lih i3, hi(u6)
        movi r26, i3:lo(u6)
        . | lh r13, [r23+0x14a] | lw r14, [r23+0x180]
u6:
        lih i3, hi(u7)
        movi r26, i3:lo(u7)
        . | sw r1, [r23+0x1c0]
u7:

# Refused after the allowed fills
        . | lw r15, [r24+0x004] | lw r16, [r24+0x104]
        lih i3, hi(u8)
        movi r26, i3:lo(u8)
        . | lw r17, [r24+0x008] | lw r18, [r23+0x3fc]
u8:
        lih i3, hi(done)
        movi r26, i3:lo(done)
        trap 31
done:   j done
