        .org 0
        .entry start
start:  j main

# Trap handler: log CAUSE and FADDR, point the fused immediates at an allowed page, resume at r26
        .org 0x400
trap:
        mfc r28, cause
        . | sw r28, [r30+0] | mfc r29, faddr
        . | sw r29, [r30+4] | mti i1, r23
        addi r30, r30, 8 | . | mti i2, r23
        mtc epc, r26
        rte

        .org 0x1000
main:
        lih i3, hi(0x00202000)
        movi r20, i3:lo(0x00202000)
        lih i3, hi(0x00200000)
        movi r21, i3:lo(0x00200000)
        lih i3, hi(0x00101000)
        movi r22, i3:lo(0x00101000)
        movi r23, i3:lo(0x00101000)
        lih i3, hi(0x00101f00)
        movi r30, i3:lo(0x00101f00)
        movi r25, 0 | movi r1, 0x5a

# Set 1, written by the core while set 0 is active
        lih i3, hi(0xffffffe0)
        movi r2, i3:lo(0xffffffe0)
        movi r3, 0x107
        . | sw r0, [r20+0x200] | sw r2, [r20+0x204]
        . | sw r3, [r20+0x208]
        lih i3, hi(0x001010e0)
        movi r2, i3:lo(0x001010e0)
        movi r3, 0x117
        . | sw r22, [r20+0x210] | sw r2, [r20+0x214]
        . | sw r3, [r20+0x218]
        lih i3, hi(0x00101040)
        movi r2, i3:lo(0x00101040)
        movi r3, 0x131
        . | sw r2, [r20+0x220] | sw r2, [r20+0x224]
        . | sw r3, [r20+0x228]
        lih i3, hi(0x00003000)
        movi r2, i3:lo(0x00003000)
        movi r4, i3:lo(0x000030e0)
        movi r3, 0x147
        . | sw r2, [r20+0x230] | sw r4, [r20+0x234]
        . | sw r3, [r20+0x238]
        movi r2, i3:lo(0x00003080)
        movi r3, 0x107
        . | sw r2, [r20+0x240] | sw r2, [r20+0x244]
        . | sw r3, [r20+0x248]
        movi r2, 0x100
        lih i3, hi(0x00001100)
        movi r2, i3:lo(0x00001100)
        movi r3, 0x103
        . | sw r2, [r20+0x250] | sw r2, [r20+0x254]
        . | sw r3, [r20+0x258]
        . | lw r4, [r20+0x258] | lw r5, [r20+0x228]
        . | lw r6, [r20+0x000]

# Ask the AP for MPU_COMMIT set=1 and spin in a buffered loop whose granule set 1 cannot execute
        lih i3, hi(after_switch)
        movi r26, i3:lo(after_switch)
        movi r7, 1
        . | sw r7, [r21+0x048]
        j spin_setup
        .org 0x10f8
spin_setup:
        loop0 1000, spin_end
        .org 0x1100
spin:
        . | lw r5, [r20+0x000]
        addi r8, r8, 1 | . | bne r5, r25, spin_exit
spin_end:
        trap 30
spin_exit:
        j after_switch

# Supervisor: overlapping regions, a store refused in slot 2 and in slot 1
        .org 0x1200
after_switch:
        . | lw r9, [r22+0x40] | lw r10, [r22+0x00]
        lih i3, hi(s1)
        movi r26, i3:lo(s1)
        . | sw r1, [r22+0x00] | sw r1, [r22+0x40]
s1:
        lih i3, hi(s2)
        movi r26, i3:lo(s2)
        . | sw r1, [r22+0x44] | lw r11, [r22+0x08]
s2:
        . | lw r12, [r20+0x000]

# ag0 on a page user code cannot read, ag1 on one it can
        lih i3, hi(0x00102000)
        movi r2, i3:lo(0x00102000)
        movi r3, 4
        mtc ag0.base, r2
        mtc ag0.strd, r3
        mtc ag1.base, r22
        mtc ag1.strd, r3

# Enter user code at 0x3000 with IE clear
        lih i3, hi(user)
        movi r2, i3:lo(user)
        mtc epc, r2
        movi r2, 2
        mtc tstatus, r2
        rte

        .org 0x3000
user:
        . | lw r13, [r22+0x00] | lw r14, [r22+0x40]
        lih i3, hi(u1)
        movi r26, i3:lo(u1)
        . | sw r1, [r22+0x08]
u1:
        . | sw r1, [r22+0x48]
        lih i3, hi(u2)
        movi r26, i3:lo(u2)
        . | lw r15, [r22+0x08] | lw r16, [r22+0x100]
u2:
        lih i3, hi(u3)
        movi r26, i3:lo(u3)
        lih i1, 0x00102
u3:
        . | lw r17, [r25+i1:0x010]
        lih i3, hi(u4)
        movi r26, i3:lo(u4)
        lih i2, 0x00102
u4:
        lih i2, 0x00101 | lw r18, [r25+i2:0x020]
        lih i3, hi(u5)
        movi r26, i3:lo(u5)
        lw r19, ag0
u5:
        lw r19, ag1
        mfi r24, i2
        lih i3, hi(u6)
        movi r26, i3:lo(u6)
        j 0x3080
u6:
        trap 31

        .org 0x3080
        movi r24, 1
        trap 31
