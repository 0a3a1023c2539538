        .org 0
        .entry start
start:  lih i0, hi(0x00101000)
        movi r1, i0:lo(0x00101000) | movi r2, 0x5a | movi r4, 0x77
        lih i1, hi(0x80080000)
        movi r8, i1:lo(0x80080000) | movi r5, 0x33
        movi r9, i0:lo(0x00101038)
        mtc ag0.base, r9
        movi r9, 8
        mtc ag0.strd, r9

# Watchpoint 0 reads 0x0010_1040 exactly: stores to it and loads around it pass
        . | sw r2, [r1+0x40]
        . | lw r3, [r1+0x44]
        . | lw r3, [r1+0x3c]
        . | lb r3, [r1+0x41]
        . | lbu r3, [r1+0x43]
        . | sd r4, [r1+0x40]
        . | sw r2, [r1+0x40] | lw r6, [r1+0x48]
        . | lw r6, [r1+0x3c] | sh r2, [r1+0x40]
hit1:   . | lw r3, [r1+0x40]
after1: addi r10, r10, 1
        . | sw r3, [r1+0x40] | lw r6, [r1+0x20]
hit2:   . | lw r6, [r1+0x80] | lw r7, [r1+0x40]
after2: addi r10, r10, 1
hit3:   . | ld r6, [r1+0x40]
after3: addi r10, r10, 1
        . | lw r3, ag0
hit4:   . | lw r3, ag0
after4: addi r10, r10, 1

# A bundle that traps sets off no watchpoint, even with a load of the word
        lih i2, hi(resume)
        movi r26, i2:lo(resume)
        . | lw r3, [r1+0x40] | lw r7, [r1+0x42]
resume:
        addi r10, r10, 1

# Watchpoint 1 reads the DRAM block at 0x8008_0100: the first load misses and halts once
hit5:   . | lw r7, [r8+0x10c]
after5: addi r10, r10, 1
        . | sw r5, [r8+0x104]
        . | lw r7, [r8+0x110]
        . | lw r7, [r8+0xfc]
        . | sb r5, [r8+0x100] | lw r7, [r8+0xf8]
hit6:   . | lhu r7, [r8+0x100] | sw r5, [r8+0x108]
after6: addi r10, r10, 1
        lih i2, hi(done)
        movi r26, i2:lo(done)
        trap 31
done:   j done

# Trap vector: resume at r26
        .org 0x400
        mfc r28, cause
        mtc epc, r26
        rte
