        .section dram
        .org 0x80403f00
; START, then six DRAM store misses that take every MSHR and hold the DTCM
; store behind them. The BUSY load waits for that store until long after the
; walk has ended.
routine: . | sw r3, [r20+12] | sw r1, [r21+0]
        . | sw r1, [r21+64] | sw r1, [r21+128]
        . | sw r1, [r21+192] | sw r1, [r21+256]
        . | sw r1, [r21+320] | sw r1, [r24+16]
poll:   . | lw r12, [r20+12]
        bne r12, r5, poll
        movi r10, 17
        ret
