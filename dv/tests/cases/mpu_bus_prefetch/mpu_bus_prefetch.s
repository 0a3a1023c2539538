#refused 0x80040000 0x800403ff
#refused 0x80050000 0x800503ff
#refused 0x80080000 0x800803ff
        .equ USER_RUN, 0x80040000
        .equ USER_COLD, 0x80050000
        .equ SUPER_RUN, 0x80080000
        .equ MPU, 0x00202000
        .equ CREG, 0x00200000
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
        movi r25, 0

# Set 1 refuses user access to two 1 KB ranges and every access to a third
        lih i3, hi(0xffffffe0)
        movi r2, i3:lo(0xffffffe0)
        movi r3, 0x177
        . | sw r25, [r20+0x200] | sw r2, [r20+0x204]
        . | sw r3, [r20+0x208]
        movi r3, 0x107
        lih i3, hi(USER_RUN)
        movi r2, i3:lo(USER_RUN)
        movi r4, i3:lo(USER_RUN + 0x3e0)
        . | sw r2, [r20+0x210] | sw r4, [r20+0x214]
        . | sw r3, [r20+0x218]
        lih i3, hi(USER_COLD)
        movi r2, i3:lo(USER_COLD)
        movi r4, i3:lo(USER_COLD + 0x3e0)
        . | sw r2, [r20+0x220] | sw r4, [r20+0x224]
        . | sw r3, [r20+0x228]
        movi r3, 0x100
        lih i3, hi(SUPER_RUN)
        movi r2, i3:lo(SUPER_RUN)
        movi r4, i3:lo(SUPER_RUN + 0x3e0)
        . | sw r2, [r20+0x230] | sw r4, [r20+0x234]
        . | sw r3, [r20+0x238]
        . | lw r5, [r20+0x238]

# Ask the AP for set 1
        movi r7, 1
        . | sw r7, [r21+0x048]
wait_set:
        . | lw r5, [r20+0x000]
        . | . | beq r5, r25, wait_set

# Supervisor code in the two lines below the range that refuses everyone
        lih i3, hi(s1)
        movi r26, i3:lo(s1)
        movi r3, i3:lo(s1)
        lih i3, hi(super_lines)
        movi r2, i3:lo(super_lines)
        . | . | jr r2
s1:

# Enter user code with IE clear
        lih i3, hi(user)
        movi r2, i3:lo(user)
        mtc epc, r2
        movi r2, 2
        mtc tstatus, r2
        rte

        .org 0x3000
user:
# Four lines run straight up to the first refused line
        lih i3, hi(u1)
        movi r26, i3:lo(u1)
        movi r3, i3:lo(u1)
        lih i3, hi(user_lines)
        movi r2, i3:lo(user_lines)
        . | . | jr r2
u1:

# One line entered cold, so its demand miss asks for the refused line above
        lih i3, hi(u2)
        movi r26, i3:lo(u2)
        movi r3, i3:lo(u2)
        lih i3, hi(cold_line)
        movi r2, i3:lo(cold_line)
        . | . | jr r2
u2:
        lih i3, hi(done)
        movi r26, i3:lo(done)
        trap 31
done:   j done

# Permitted DRAM code ending on the last word below a refused line. The jump
# back leaves fetch running on into the refused line until EX1 redirects it.
        .org USER_RUN - 0x100
user_lines:
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1
        addi r5, r5, 1 | addi r6, r6, 1 | jr r3

        .org USER_COLD - 0x40
cold_line:
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1
        addi r5, r5, 1 | addi r6, r6, 1 | jr r3

        .org SUPER_RUN - 0x80
super_lines:
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1 | addi r7, r7, 1
        addi r5, r5, 1 | addi r6, r6, 1
        addi r5, r5, 1 | addi r6, r6, 1 | jr r3
