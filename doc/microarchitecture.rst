Microarchitecture
=================

The core is an in-order pipeline of eight stages that issues one bundle of up
to three operations per cycle. Fetch brings 16-byte blocks into a queue, the
aligner cuts the next bundle out of it, and decode issues the whole bundle or
nothing. All faults of a bundle are known at the end of EX2, which is the
commit point, and results are written in EX3.

Stages
------

=====  ==================================================================
Stage  Work
=====  ==================================================================
F1     next fetch address, ITCM or I-cache request
F2     16-byte block from the ITCM or an I-cache hit, block register
queue  8 words of 32 bits
AL     aligner selects the next bundle, expands P and E into three slots
DE     decode, immediate fusion, register read, scoreboard, issue
EX1    ALU results, branch resolution, address add, multiplier stage 1,
       bank conflict check, forwarding decision against older stores
EX2    DTCM read, 32x32 multiply done, commit point at the end
EX3    DMAC done, write-back of all results
=====  ==================================================================

Latencies to a dependent bundle are 1 for ALU operations, 2 for loads and 32x32
multiplies, and 3 for DMACs. A DMAC that accumulates into the result of the
DMAC just before it issues without a stall, through the late bypass into EX3. A
branch mispredict costs 4 cycles.

All holds of the pipeline come from registered state. The only same-cycle path
is the acceptance rule of the queue, which uses the drain of the aligner in
this cycle.

Memories
--------

=============  ======================================  ==================  =====
Memory         Organization                            Macro               Count
=============  ======================================  ==================  =====
ITCM           4 regions x 2048 x 128                  fakeram_256x128     32
DTCM           8 banks x 2048 x 64, two 32-bit halves  fakeram7_2048x39    16
I-cache data   4 ways x 512 x 128                      fakeram_256x128     8
D-cache data   2 ways x 4 columns of 512 x 32          fakeram7_256x32     16
=============  ======================================  ==================  =====

The macros have no write mask. A write narrower than a macro row is therefore
merged or becomes an atomic read-modify-write. The I-cache tags sit in one
fakeram7_256x32 per way (Cache microarchitecture). The D-cache tags, the BTB
and the register file are flops. Each RAM is placed behind mz_ram_sp, whose
simulation model returns unknown read data in any cycle that does not follow a
read.

Unit notes
----------

We keep one note per unit:

- Fetch microarchitecture
- Core pipeline
- Execute leaf units
- Memory microarchitecture, for the LSU and the TCM
- Cache microarchitecture, for the I-cache, the shared AXI master and region 4
- D-cache
- Host port microarchitecture
- DMA microarchitecture
- Interrupt controller
- MPU microarchitecture
- Debug unit microarchitecture

The cases that the architecture leaves open are settled in Rules beyond the
architecture.
