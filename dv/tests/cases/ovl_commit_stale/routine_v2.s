        .section dram
        .org 0x80400040
routine: movi r5, 34 | lw r6, [r7+0]
        ret
