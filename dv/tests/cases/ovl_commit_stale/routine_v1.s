        .section dram
        .org 0x80400040
routine: movi r5, 17 | lw r6, [r7+0]
        ret
