Interface specification
=======================

mz_dsp is the top level. It has one clock, clk_i, at 360 MHz, and all ports are
synchronous to it. The operations of the core are given in Instruction set and
the host commands in Mailbox protocol.

Ports
-----

Each bus port is a request struct and a response struct, passed to mz_dsp as
type parameters. The defaults are in mz_pkg.

===============  =====  ==================  ===========================================
Port             Dir    Type                Use
===============  =====  ==================  ===========================================
clk_i            in     logic               the clock
rst_ni           in     logic               system reset, active low, asynchronous
dbg_presetn_i    in     logic               debug reset (APB PRESETn), active low
host_req_i       in     mz_axi64_req_t      64-bit AXI4 slave, AP side
host_rsp_o       out    mz_axi64_rsp_t
cache_req_o      out    mz_axi128_req_t     128-bit AXI4 master of the caches
cache_rsp_i      in     mz_axi128_rsp_t
dma_req_o        out    mz_axi128_req_t     128-bit AXI4 master of the DMA
dma_rsp_i        in     mz_axi128_rsp_t
apb_req_i        in     mz_apb_req_t        APB debug port, 4 KB
apb_rsp_o        out    mz_apb_rsp_t
irq_i[31:0]      in     logic               level interrupts, sources 32 to 63
ap_irq_o         out    logic               DSP-to-AP doorbell interrupt, level
trace_o          out    mz_trace_t          retire records and trace events
===============  =====  ==================  ===========================================

trace_o carries one retire record per committed or trapped bundle and per
interrupt entry, each system-port write into the DTCM and each system-port
write into the ITCM, and the trace events given below. All pass through one
output register. A retire record is also registered at commit, so it appears
two cycles after the cycle in which its bundle commits, which is four cycles
after the bundle issues. A DTCM write appears in the cycle after it reaches the
bank and an ITCM write in the cycle after its grant. trace_o feeds the
testbench and can also feed a trace encoder.

The ITCM write record (mz_itcm_write_t) gives the source (SysSrcHost,
SysSrcDma or SysSrcDebug), the 16-byte aligned address, the data and the byte
enables of one granted write that mz_tcm did not answer with an error. Bytes
whose enable is clear are unchanged.

Retire record
~~~~~~~~~~~~~

The record (mz_retire_t) is valid for one cycle per bundle that commits or
traps, and for every interrupt entry.

- pc, len and next_pc give the address of the bundle, its length in words and
  the address of the next bundle to run, after loop back edges. word holds the
  raw words of the bundle, and is zero for a bundle that traps on a fetch
  cause.
- A trapped bundle has all write enables clear, trap set, cause and faddr as the
  trap sets them, and next_pc equal to ``VBASE + 0x400``.
- slot[s] gives the data register write of slot s. A 32-bit write has rd_pair
  clear and bits 63:32 of rd_data zero. A pair write names the even register and
  carries the 64-bit value. CALL and CALLR write r31 through slot 2. imm_we,
  imm_idx and imm_data give the immediate register write of the slot.
- store[m] gives the store of memory slot m (0 for slot 1, 1 for slot 2), with
  the data masked to the access size.
- ag[m] gives the new INDEX of the generator that memory slot m used.
- cr_we, cr_idx and cr_data give an MTC write, after bits shown as zero are
  dropped. loop[n] is set when a LOOP or a back edge changes loop n, and
  carries all three loop registers after the bundle. An MTC to LSn, LEn or LCn
  leaves loop[n] clear and shows in cr_we.
- An interrupt entry has a record of its own, with irq set and irq_source the
  source taken. Its pc is the interrupted PC that entry pushes, len and word are
  zero, trap and all write enables are clear, and next_pc is
  ``VBASE + 16 * irq_source``. All other records have irq clear.
- dbg_halt is set when the core halted for the debugger right after this
  bundle. A committed BKPT bundle with dbg_halt set entered debug and did not
  trap.

Trace events
~~~~~~~~~~~~

Three more fields of trace_o report state changes that no bundle makes. They
pass the same output register as the retire record, and the model applies them
after the retire record of the same cycle. An mpu or dbg event is valid for one
cycle, and irq is given in every cycle.

- mpu (mz_mpu_trace_t) has three write slots, in the order core write, host
  lane 0, host lane 1. A slot gives the block offset and the value stored,
  after dropped bits, for each write that reached a region register of the
  inactive set, whether or not the value changed. Later slots win where two
  name one register. sw_valid and sw_set give a set switch, which follows the
  writes of its cycle. A switch taken after a bundle appears with the record
  of that bundle.
- dbg (mz_dbg_trace_t) gives a debugger write of DPC or a core register as
  kind (0 data register, 1 immediate register, 2 control register, 3 PC),
  index and the value kept, so a control register write shows only the bits
  that an MTC keeps. It appears two cycles after the core took the write,
  while the core is halted.
- irq (mz_irq_trace_t) gives the edge inputs of sources 16 to 31 in its field
  ``inputs`` (bit n is source 16 + n) in each cycle, including cycles with no
  record. Bit n shows the value that mz_irq sampled at the end of the cycle
  whose retire record it comes with. Where bit n reads 1 and read 0 in the
  cycle before, source 16 + n becomes pending after the retire record of the
  cycle, and an entry of the source can be taken from the next record on. A
  load of IRQ_PENDING0 reads the register before its bundle commits, and a
  load in any of the next three records may read the bit either way. mz_irq
  starts from zero after a core reset, and the first cycle after the reset
  compares against 0.

Address map
-----------

The core, the host port and the DMA share one 32-bit map.

=============  ========  ===========================  ===========  ===========  ==================
Base           Size      Target                       Core fetch   Core data    Host port
=============  ========  ===========================  ===========  ===========  ==================
0x0000_0000    128 KB    ITCM regions 0 to 3, 32 KB   LIVE only    fault        see below
0x0002_0000    0-24 KB   ITCM region 4 (cache ways)   LIVE only    fault        see below
0x0010_0000    128 KB    DTCM                         fault        yes          yes
0x0020_0000    64 KB     registers                    fault        core-local   host registers
0x8000_0000    2 GB      DRAM                         I-cache      D-cache      DECERR
other                                                 fault        fault        DECERR
=============  ========  ===========================  ===========  ===========  ==================

Region 4 covers 8 KB for each converted I-cache way. Host and DMA accesses past
the converted size get DECERR.

Host port
---------

The slave takes INCR, WRAP and FIXED bursts of 1 to 8 bytes per beat, with reads
and writes in parallel. Each beat is decoded at its address and performed
separately, and each read beat carries its response. A write burst gets one B
response. It is DECERR if any beat was DECERR, else SLVERR if any beat was
SLVERR, else OKAY. A beat that gets an error writes nothing. Exclusive
accesses are performed as normal ones and answered OKAY, so an exclusive
sequence always reports failure to the master.

========================================  ============  ============
Access                                    Read          Write
========================================  ============  ============
ITCM region, LOADING                      OKAY          OKAY
ITCM region, SEALED or LIVE               OKAY          SLVERR
ITCM region 4 past the converted size     DECERR        DECERR
DTCM                                      OKAY          OKAY
host register                             OKAY          OKAY
reserved register offset                  SLVERR        SLVERR
register lane with a partial strobe       --            SLVERR
unmapped                                  DECERR        DECERR
========================================  ============  ============

A register is 32 bits. A 64-bit beat to the register block reaches the two
registers of its two lanes, and a lane whose strobes are all zero is left alone.
A 64-bit beat that writes CMD and ARG0 starts the command with the ARG0 of that
beat.

Two writes to one ITCM row (16 bytes) from the two halves of an aligned beat
pair in one INCR or WRAP burst are merged into one row write. Any other write
narrower than a row is a read-modify-write of the row, done atomically.

DMA master
----------

``dma_req_o`` carries only INCR bursts of 1 to 8 beats of 16 bytes with full
strobes. The AXI ID is the channel number (0 to 7), AxCACHE is 0011, AxPROT and
AxLOCK are zero, and no burst crosses a 4 KB boundary. At most four bursts are
outstanding, reads and writes together. AW is issued only once all beats of
its burst are buffered, and W beats follow AW order.

Cache master
------------

``cache_req_o`` carries I-cache fills on IDs 0 to 7 and D-cache traffic on IDs
8 to 15 (Cache microarchitecture, Shared AXI master). The D-cache reads lines on
ARID 8 to 11 (one per MSHR) and writes back on AWID 12 and 13 (one per
write-back buffer entry), with one transaction per ID at a time. Each burst is
4 beats of 16 bytes within one line. D-cache fills are WRAP bursts from the beat
that missed, and write-backs are INCR bursts from the line base with all strobes
set. The D-cache does not have a read and a write of one line outstanding
together.

An I-cache read of a line waits while a write to that line has not had its B
response, so code written through the D-cache and cleaned is fetched new after
the I-cache range invalidate.

Host registers
--------------

The host register block is placed at 0x0020_0000 on the slave port. The core
sees its registers at the same offsets, and the mailbox words appear on both
sides. W1S and W1C bits are set or cleared by writing ones.

======  =============  =====  ========  ==============================================
Offset  Name           Host   Core      Contents
======  =============  =====  ========  ==============================================
0x000   CORE_CTRL      RW     --        bit 0 RUN, bit 1 RESET
0x004   CORE_STATUS    R      --        bit 0 RUNNING, 1 RESETTING, 2 WFI, 3 HALTED
0x008   BOOT_PC        RW     --        first PC after RUN, bits 1:0 zero, reset 0
0x00C   OVL_CH         RW     --        DMA channel used by OVL_LOAD, reset 7
0x010   CMD            RW     --        command code, a write starts it
0x014   ARG0           RW     --        first argument
0x018   ARG1           RW     --        second argument
0x01C   ARG2           RW     --        third argument
0x020   CMD_STATUS     R      --        bit 0 BUSY, 1 DONE, 2 REFUSED, 15:8 ERR
0x024   REGION_STATE   R      R         bits 2r+1:2r the state of region r, r = 0..4
0x028   ITCM_WAYS      R      R         converted I-cache ways, 0 to 3
0x030   ID             R      R         part, release, see below
0x034   CONFIG         R      R         sizes of the build, see below
0x040   A2D_SET        W1S    --        raises AP-to-DSP doorbells 15:0
0x044   A2D_PENDING    R      W1C       AP-to-DSP doorbells 15:0, IRQ sources 0-15
0x048   D2A_SET        --     W1S       raises DSP-to-AP doorbells 15:0
0x04C   D2A_PENDING    W1C    R         DSP-to-AP doorbells 15:0
0x050   D2A_IRQ_EN     RW     --        ap_irq_o enables, reset 0
0x080   A2D_MSG[n]     RW     R         message word n = 0..15, at 0x080 + 4n
0x0C0   D2A_MSG[n]     R      RW        message word n = 0..15, at 0x0C0 + 4n
0x200   DMA_STATUS[n]  R      --        STATUS of DMA channel n = 0..7, at 0x200 + 8n
0x204   DMA_BYTES[n]   R      --        BYTES of DMA channel n = 0..7, at 0x204 + 8n
======  =============  =====  ========  ==============================================

Region states are 0 LOADING, 1 SEALED and 2 LIVE. On the core side an offset
marked -- is reserved and traps LOAD_UNMAPPED or STORE_UNMAPPED, a core write to
a read-only register is dropped, and D2A_SET reads as zero. ``ap_irq_o`` is
high while ``D2A_PENDING & D2A_IRQ_EN`` is not zero. All other offsets below
0x1000 are reserved.

For the host, an offset marked -- in the Host column and every offset from
0x1000 up other than the MPU block (`MPU registers`_) are reserved register
offsets, answered SLVERR. Host writes to a read-only register are ignored and
answered OKAY, W1S registers read as zero, and CMD, OVL_CH, BOOT_PC and
D2A_IRQ_EN keep bits 7:0, 2:0, 31:2 and 15:0 (one bit per doorbell).
A set and a clear of one doorbell in the same cycle leave it set. HALTED reads 1
only while a debugger halts the core, so a core held after reset reads zero in
CORE_STATUS.

DMA_STATUS[n] and DMA_BYTES[n] read the STATUS and BYTES registers of the
channel (`DMA channel registers`_), so the AP can see how a transfer ended and
how many bytes of it landed, for example after DMA_ABORT or an OVL_LOAD that
failed. A 64-bit read at 0x200 + 8n returns both.

Core control
~~~~~~~~~~~~

After the system reset the core is held, with all ITCM regions LOADING. Boot
consists of host writes into region 0, ``OVL_COMMIT region=0`` and a write of
RUN. RUN starts the core at BOOT_PC when it is held and is ignored otherwise. It
reads 1 while the core runs.

Writing 1 to RESET starts the core-reset sequence, which reads 1 until the core
is held again. The sequence runs these steps:

#. block fetch, prefetch and new cache requests
#. let the store buffer drain
#. clean the D-cache
#. wait for all outstanding transactions on the cache master
#. reset the core domain for four cycles

A write-back that fails in the clean is not reported, because DC_ERR and
interrupt source 26 are reset with the core. RUN then starts the core again.
Where RUN and RESET are written together, RESET wins.

CMD_STATUS
~~~~~~~~~~

A write to CMD while BUSY is clear starts a command, sets BUSY and clears DONE,
REFUSED and ERR. The command ends by clearing BUSY and setting DONE, with ERR zero
for success or an error code. A write to CMD while BUSY is set is refused. It
sets REFUSED and leaves the running command, ERR and DONE alone. The codes and
commands are given in Mailbox protocol.

ID and CONFIG
~~~~~~~~~~~~~

A driver reads ID and CONFIG to learn which block and which build it talks to.
Both are constants of the build, taken from its configuration.

========  =======  ======  ==================================================
Register  Bits     Field   Contents
========  =======  ======  ==================================================
ID        31:16    PART    0x4D5A ("MZ")
ID        15:8     MAJOR   release major number, 1
ID        7:0      MINOR   release minor number, 0
CONFIG    3:0      ITCM    log2 of the ITCM size of regions 0 to 3 in KB
CONFIG    7:4      DTCM    log2 of the DTCM size in KB
CONFIG    11:8     IWAYS   I-cache ways, before any conversion by REPART
CONFIG    15:12    DCACHE  log2 of the D-cache size in KB
CONFIG    19:16    DMA     DMA channels
CONFIG    31:20    --      zero
========  =======  ======  ==================================================

The default build reads ID = 0x4D5A_0100 and CONFIG = 0x0008_4477 (128 KB
ITCM, 128 KB DTCM, four I-cache ways, a 16 KB D-cache and eight channels).

Core-local blocks
-----------------

Besides the host registers, the core-local window holds four blocks, at 0x1000
(interrupts), 0x2000 (MPU), 0x3000 (cache control) and 0x4000 (DMA channels).

Interrupt registers
~~~~~~~~~~~~~~~~~~~

The interrupt block is placed at offset 0x1000 of the core-local window, and
only the core reaches it. mz_irq has 64 sources:

========  ==========================  =======  ===================================
Source    Origin                      Kind     Cleared by
========  ==========================  =======  ===================================
0-15      A2D_PENDING bits 15:0       level    core W1C to A2D_PENDING
16-23     DMA channels 0 to 7         edge     entry, or W1C to IRQ_PENDING0
24        debug unit, DCTRL.IRQ or    edge     entry, or W1C to IRQ_PENDING0
          watchpoint
25        performance counter         edge     entry, or W1C to IRQ_PENDING0
          overflow
26        D-cache imprecise bus       edge     entry, or W1C to IRQ_PENDING0
          error
27        command sequencer, command  edge     entry, or W1C to IRQ_PENDING0
          ended
28-31     reserved, raised only by    edge     entry, or W1C to IRQ_PENDING0
          IRQ_SET0
32-63     irq_i[31:0]                 level    the device lowering irq_i
========  ==========================  =======  ===================================

A doorbell is pending while its A2D_PENDING bit is set, and a line source
follows its irq_i bit one cycle later. An edge source becomes pending one cycle
after a rising edge of its input or a W1S to IRQ_SET0, and stays pending until
it is cleared. Where a set and a clear of one edge source meet in a cycle, it
stays pending.

======  =============  ====  =================================================
Offset  Name           Core  Contents
======  =============  ====  =================================================
0x1000  IRQ_PENDING0   W1C   pending sources 31:0. Bits 15:0 read A2D_PENDING
                             and ignore writes.
0x1004  IRQ_PENDING1   R     pending sources 63:32, irq_i as sampled
0x1008  IRQ_SET0       W1S   raises edge sources 31:16, reads zero
0x1010  IRQ_ENABLE0    RW    enables of sources 31:0, reset 0
0x1014  IRQ_ENABLE1    RW    enables of sources 63:32, reset 0
0x1020  IRQ_PRIO[n]    RW    priorities of sources 8n to 8n+7, n = 0..7, at
                             0x1020 + 4n. Bits 4k+2:4k hold source 8n+k,
                             bits 4k+3 are zero. Reset 0.
0x1040  IRQ_ACTIVE     R     bit p set while level p is running
======  =============  ====  =================================================

All other offsets from 0x1000 to 0x1FFF are reserved and trap LOAD_UNMAPPED
or STORE_UNMAPPED. A write to a read-only register or bit is dropped. The
registers are in the core reset domain.

Source 24 is raised by a debugger write of 1 to DCTRL bit 3 (IRQ), and by a
committed bundle that hits a watchpoint with WP_CTRL bit 2 (IRQ) set, which
then does not halt the core. A run-mode monitor on the core is called this way
without halting it. Source 27 is raised once for each mailbox command that
ends, in the cycle CMD_STATUS.DONE rises, whatever ERR holds. A refused CMD
write ends no command and raises nothing.

Both units drive a one-cycle pulse from a flop, and each event gives one edge.
Watchpoint hits in back-to-back bundles are the exception and give one edge
together. An event that meets a core reset is lost with the rest of the
interrupt state.

A unit whose output stays high until software clears it (the performance
counter overflow, for example) gives one edge per rising of the output. Its
handler clears the event at the unit and reads the status of the unit again
until it reads zero, because an event that arrives while the output is still
high makes no new edge.

A store to these registers takes effect when it leaves the store buffer, after
the bundle has committed. RETI waits for the stores of older bundles to leave
the buffer (Instruction set, Interrupts). A handler that clears its source with
a store (to IRQ_PENDING0, A2D_PENDING or a register of the unit) and then
returns at once is therefore not entered again for the same event. A store in
the RETI bundle itself is not ordered this way, because it enters the store
buffer when RETI commits.

MPU registers
~~~~~~~~~~~~~

The MPU block at 0x2000 is reached by the core with 32-bit supervisor accesses
and by the host on the slave port at ``0x0020_2000``. Both sides see the same
registers. s is the set (0 or 1) and r the region (0 to 15).

==========================  ===========  =====  =====  =============================================
Offset                      Name         Host   Core   Contents
==========================  ===========  =====  =====  =============================================
0x2000                      MPU_STATUS   R      R      bit 0 ACTIVE, the active set, reset 0
0x2100 + 0x100 s + 16 r     MPU_BASE     RW     RW     bits 31:5 first 32-byte granule, reset 0
0x2104 + 0x100 s + 16 r     MPU_LIMIT    RW     RW     bits 31:5 last granule, inclusive, reset
                                                       0xFFFF_FFE0 for r = 0, else 0
0x2108 + 0x100 s + 16 r     MPU_PERM     RW     RW     bits 2:0 supervisor R, W, X, bits 6:4 user
                                                       R, W, X, bit 8 EN, reset 0x177 for r = 0,
                                                       else 0
==========================  ===========  =====  =====  =============================================

All other offsets of the block are reserved. A write to a register of the
active set is dropped and answered like a write to a read-only register. The
region rules and the set switch are given in MPU microarchitecture (Regions,
Set switch).

Cache control registers
~~~~~~~~~~~~~~~~~~~~~~~

The cache control block is split in two halves. The I-cache has offsets 0x3000
to 0x37FF and the D-cache 0x3800 to 0x3FFF. The I-cache registers are core-local
only, need supervisor mode and are in the core reset domain.

======  ============  =====  ==================================================
Offset  Name          Core   Contents
======  ============  =====  ==================================================
0x3000  IC_LOCK       RW     bits 3:0, way w is not chosen as a victim while
                             bit w is set, reset 0
0x3004  IC_INV_ADDR   RW     first byte of the invalidate range, reset 0
0x3008  IC_INV_LEN    RW     length of the range in bytes, reset 0
0x300C  IC_INV_CTRL   RW     write bit 0 START, read bit 0 BUSY
======  ============  =====  ==================================================

START invalidates all I-cache lines that hold a byte from IC_INV_ADDR up to
``IC_INV_ADDR + IC_INV_LEN - 1`` (up to 0xFFFF_FFFF where the sum passes it),
and drops fetch queue, BTB and loop buffer words in that range. A length of 0
covers nothing. BUSY reads 1 from the START write until the invalidate is
done, and a START while BUSY is set is ignored. The invalidate is done once the
lines are cleared and the commit stage has redirected fetch at a bundle
boundary, so bundles that decode took from the old lines are fetched again.
After BUSY reads 0 no fetch returns a byte of a covered line and no bundle
fetched from one retires, so the code can run from the range without an ISYNC.
OVL_COMMIT invalidates the DRAM source of its overlay by the same rule. Other
I-cache offsets are reserved.

IC_INV_CTRL reads zero in bits 31:1, and BUSY reads 0 after a core reset. A
load after the START store may read BUSY 1 or 0, because a short invalidate can
end before the load reaches the block. Once a load has read BUSY 0, BUSY reads
0 until the next START.

D-cache registers
~~~~~~~~~~~~~~~~~

The D-cache registers are core-local only. Offsets of 0x3800 to 0x3FFF that
are not listed are reserved.

======  ============  ====  =====================================================
Offset  Name          Core  Contents
======  ============  ====  =====================================================
0x3800  DC_START      RW    first byte of the range, bits 31:6 kept, reset 0
0x3804  DC_END        RW    last byte of the range, bits 31:6 kept, reset 0
0x3808  DC_CMD        W     bits 1:0 start a walk (1 CLEAN, 2 INVALIDATE,
                            3 CLEAN_INVALIDATE), 0 does nothing, reads as zero
0x380C  DC_STATUS     R     bit 0 BUSY, bits 15:8 sets the walk has visited
0x3810  DC_ERR        W1C   bit 0 PENDING, bit 1 WB (the last error was a
                            write-back)
0x3814  DC_ERR_ADDR   R     line address of the last failed store-miss fill or
                            write-back
======  ============  ====  =====================================================

A walk covers the lines from the line of DC_START to the line of DC_END, and
none when DC_END is below DC_START. A write to DC_CMD while BUSY is set is
dropped. BUSY reads 1 from the cycle after the DC_CMD write reaches the block
until all lines of the range are dropped or written back and each write-back
that the walk started has its B response. Software polls DC_STATUS for
completion. A clean followed by an I-cache invalidate of the same range is
therefore safe once BUSY reads 0.

The architectural effect of a walk is on DRAM and on later loads only:

- CLEAN makes DRAM hold all stores to the range that drained before the walk.
- INVALIDATE drops the lines. A later load of the range reads DRAM, and a
  store still held only in a dropped line is lost.
- CLEAN_INVALIDATE does both, so no store is lost and later loads read DRAM.

DC_ERR.PENDING drives interrupt source 26 (imprecise bus error) and is set by a
failed fill that held store data or a write-back that got SLVERR or DECERR.

Reading the D-cache status
^^^^^^^^^^^^^^^^^^^^^^^^^^

A core load sees these registers as follows. All of them read zero after a core
reset.

- DC_STATUS reads zero in bits 31:16 and 7:1. Bits 15:8 (SETS) count the sets
  the walk has visited. The DC_CMD write that starts a walk clears them, and
  they stop at the number of sets the walk visits, which is the number of lines
  of the range up to 128, or 0 for an empty range. They keep that count until
  the next walk, so software can still see after the end how far the walk went.
- A load after the DC_CMD store may read BUSY 1 or 0. While BUSY reads 1, SETS
  never goes below the value an earlier load of the same walk read. A load that
  reads BUSY 0 reads the full count of the walk, and later loads read the same
  value until the next walk starts. A write to DC_CMD in this window may have
  been dropped, so the count of either walk is then legal.
- DC_ERR reads zero in bits 31:2. A failed store-miss fill sets PENDING, clears
  WB and writes its line to DC_ERR_ADDR. A failed write-back sets PENDING and WB
  and writes its line. A line address has bits 5:0 zero. A failed fill whose
  MSHR held no store bytes changes neither register.
- The registers change a few cycles after the last read beat or the B response
  of the failed transfer, so a load may still return the value from before.
  Once a load has seen a change, no later load returns an older value.
- Writing 1 to PENDING or WB clears that bit. DC_ERR_ADDR keeps the last line.

DMA channel registers
~~~~~~~~~~~~~~~~~~~~~

Channel n has eight words at ``0x4000 + 0x20 * n`` in the core-local block. The
block is not reachable from the host port, which starts and stops channels
with OVL_LOAD and DMA_ABORT and reads STATUS and BYTES at DMA_STATUS[n] and
DMA_BYTES[n] of the host register block. Offsets 0x4100 and above and words 5
to 7 of each channel are reserved and answer err, as does any access that is not
a 32-bit word.

======  ========  ======  =======================================================
Offset  Name      Core    Contents
======  ========  ======  =======================================================
0x00    CTRL      W       bit 0 START, bit 1 ABORT, reads 0
0x04    STATUS    R/W1C   bit 0 BUSY (R), 1 DONE, 2 ERROR, 3 ABORTED, 4 FRAME,
                          bits 10:8 ERR (R)
0x08    DESC      RW      first descriptor for START, then the address of the
                          descriptor in use, bits 4:0 zero
0x0C    BYTES     R       destination bytes of the current descriptor that
                          have landed
0x10    COUNT     R       descriptors completed since START
======  ========  ======  =======================================================

START while BUSY is clear sets BUSY, clears DONE, ERROR, ABORTED, ERR, BYTES
and COUNT and reads the descriptor at DESC. FRAME is left for software to
clear, and a ping-pong chain must clear it before START, or a FRAME left from
the last run hands over the first buffer while it is still being filled.
Clearing ERROR also clears ERR. BYTES is cleared when a descriptor that is not
the last completes. START while BUSY is set is ignored, and START with ABORT is
an abort. A write of DESC while BUSY is set is ignored. Interrupt source 16 + n
is high while FRAME or ERROR of channel n is set.

===  ==========  ================================================================
ERR  Name        Cause
===  ==========  ================================================================
1    DESCRIPTOR  descriptor outside the DTCM, a field not aligned as given
                 under `DMA descriptors`_, a direction not listed there, or a
                 DRAM-side row that does not lie within 0x8000_0000 to
                 0xFFFF_FFFF, with the row addresses counted without wrap
2    READ        an AXI read beat was not OKAY
3    WRITE       an AXI write response was not OKAY
4    TCM         a system-port response was not OKAY (a region not LOADING, an
                 address outside a memory)
===  ==========  ================================================================

Reading the channel status
^^^^^^^^^^^^^^^^^^^^^^^^^^

All channel registers read zero after a system reset. STATUS reads zero in bits
31:11 and 7:5. A run ends when the channel clears BUSY, and a core load of
STATUS, DESC, BYTES or COUNT sees it as follows.

- A START that finds the channel idle sets BUSY before any later core load
  reaches the block, so a driver that polls BUSY after START never takes a run
  that has not begun for one that has ended. BUSY then reads 1 at least until
  the last byte of the run has landed, which is the last system-port write of a
  read transfer or the last B response of a write transfer. After that a load
  may read BUSY 1 or 0.
- A run that OVL_LOAD starts may show the status of the run before it until
  the command sequencer has started the channel.
- DONE, ERROR, ABORTED and ERR are set in the cycle BUSY clears, so a load that
  reads BUSY 1 reads them 0. A driver can then take the end of the run from the
  one load that sees BUSY fall.
- Once a load has read BUSY 0, BUSY reads 0 until the next START, and DESC,
  BYTES, COUNT, DONE, ERROR, ABORTED and ERR keep their values, except for bits
  that software clears.
- At the end of a run, DESC holds the last descriptor read, COUNT the
  descriptors completed and BYTES the landed bytes of the current descriptor
  as DMA microarchitecture gives them (Abort, Errors). For a chain that
  ends with DONE, BYTES is the size of the LAST descriptor.
- While BUSY reads 1, a load of COUNT never returns less than an earlier load of
  the same run, and BYTES is a multiple of 16 no larger than the largest
  descriptor of the run. DESC holds the DESC value of the START or the address
  of a descriptor the channel has read since.
- FRAME may read 1 or 0 until a load has seen BUSY fall, because a descriptor
  with IRQ can end at any time. After that it reads the value left by the
  descriptors with IRQ and by W1C writes.
- A W1C of DONE, ERROR or ABORTED that reaches the channel before the end has
  no effect, so the bit may read 1 or 0 until the next START when software
  clears it before a load has seen BUSY fall.
- ABORT on a channel that has already ended changes nothing, because ABORT
  only stops a busy channel. ABORT written before a load has seen BUSY fall may
  end the run with ABORTED instead of DONE.

DMA descriptors
~~~~~~~~~~~~~~~

A descriptor is 32 bytes at a 32-byte aligned DTCM address.

======  ========  ==============================================================
Offset  Name      Contents
======  ========  ==============================================================
0x00    SRC       source byte address, bits 3:0 zero
0x04    DST       destination byte address, bits 3:0 zero
0x08    SIZE      bits 15:0 ROW_BYTES, a multiple of 16, bits 31:16 ROWS
0x0C    STRIDE    bits 15:0 SRC_STRIDE, bits 31:16 DST_STRIDE, signed bytes, bits
                  3:0 of each zero
0x10    NEXT      address of the next descriptor, bits 4:0 zero, ignored
                  with LAST
0x14    CTRL      bit 0 IRQ, bit 1 LAST, bit 2 WAIT
0x18    --        ignored
======  ========  ==============================================================

The transfer is ROWS rows of ROW_BYTES bytes. Row r starts at ``SRC + r *
SRC_STRIDE`` and goes to ``DST + r * DST_STRIDE``, and the bytes of a row are
consecutive. The direction follows from the first addresses:

- SRC in DRAM and DST in the DTCM or the ITCM is a read transfer
- SRC in the DTCM and DST in DRAM is a write transfer
- anything else is a bad descriptor

A descriptor with ROWS or ROW_BYTES zero moves nothing and completes at once.
Of its fields only NEXT is checked, so SRC, DST, ROW_BYTES, the strides and
the direction may hold any value.

When a descriptor has completed, the channel adds one to COUNT and sets FRAME
if IRQ is set. With LAST set the chain ends and the channel goes idle with
DONE. Otherwise it reads the descriptor at NEXT, first waiting until FRAME is
clear when WAIT is set. WAIT lets software rewrite a descriptor after it has
run and before the chain comes back to it.

Ping-pong frames
^^^^^^^^^^^^^^^^

Two descriptors A and B that name each other in NEXT, both with IRQ and WAIT,
fill two DTCM buffers in turn. The kernel waits for FRAME, clears it, which
lets the channel fetch the other descriptor and fill the other buffer, and then
works on the buffer just filled. Before it clears FRAME the next time it may
move the SRC of the descriptor it has just consumed to the next frame in DRAM.
A channel that runs ahead of the kernel waits in WAIT, so a buffer is never
refilled while the kernel still owns it.

Debug port
----------

The APB port is 4 KB wide (PADDR 11:0) and reaches mz_debug only. The
registers, their error responses and the run-control rules are given in Debug
unit microarchitecture (APB registers, Run control).

Reset domains
-------------

====================  ==============================  ================================  ==============================
Domain                Asserted by                     Resets                            Keeps
====================  ==============================  ================================  ==============================
system                rst_ni low                      everything                        nothing
core                  the core-reset sequence         fetch, issue, execute, LSU, MPU,  TCM contents, region states,
                                                      interrupt state, cache tags and   way map, host, DMA, debug,
                                                      control of the ways that are      mailbox
                                                      still cache
debug                 dbg_presetn_i low               mz_debug registers and requests   everything else
====================  ==============================  ================================  ==============================

rst_ni and dbg_presetn_i may change at any time, and each is first passed
through mz_reset_sync. rst_ni low asserts the system reset at once, and its
release takes effect at the second rising edge of clk_i after rst_ni rises. The
core and debug resets are asserted and released synchronously to clk_i. The
debug reset is applied in steps so that the rest of the block does not see a
partly reset request (Debug unit microarchitecture, Debug reset).

No port accepts a transfer while the logic behind it is in reset. During the
system reset the slave holds AWREADY, WREADY and ARREADY low and the masters drive
no valid. During the debug reset PREADY is low. A transfer offered in the first
cycle after a reset ends is accepted normally.

Where requests meet
-------------------

============================================  ===================================================
Case                                          Outcome
============================================  ===================================================
two loads of one bundle on one DTCM bank      slot 1 is served, slot 2 a cycle later
two stores of one bundle on one byte          the byte of slot 2 is written
core port and system port on one DTCM bank    the core is served, unless the system request has
                                              waited 4 cycles, which then wins and the core
                                              access is replayed
host and core writes to one DTCM word         each write is atomic, and bytes written by only
                                              one of them keep that value. Where both write one
                                              byte, the order is free
host, DMA and debug on the system port        round robin
a host read behind other host requests        the host keeps one in-order queue of two system-port
                                              requests, filled alternately from the read and write
                                              sides. A read can wait behind both queued requests,
                                              and each of the three can wait 4 cycles at a DTCM
                                              bank, so with the host as the only system-port
                                              requester a read under core traffic takes at most
                                              12 cycles longer than an unloaded read
fetch and a host read on one ITCM region      fetch is served unless the read has waited 4
                                              cycles
OVL_COMMIT against fetch from its region      fetch traps until the region is LIVE, then sees
                                              only the new contents
a command written while another runs          refused, REFUSED set, except a DMA_ABORT
                                              while OVL_COMMIT waits for its transfer
DMA_ABORT during an OVL_COMMIT wait           the channel is aborted, the commit goes on
                                              and ends with ABORTED if it was its transfer
core START and OVL_LOAD on channel OVL_CH     the first to reach the channel runs, the
                                              other is ignored or ends with BUSY
core START and DMA_ABORT of the idle channel  the START is taken and the abort stops the
in one cycle                                  run a cycle later, so it ends with ABORTED
DMA and fetch on one ITCM region              a DMA write goes only to a LOADING region,
                                              which fetch never reads
two loads of one bundle on one D-cache        slot 1 is served, slot 2 a cycle later, unless both
column                                        read the same row
a load and a line install on one D-cache      the install is served and the load is replayed
column
a DRAM load miss and the fill of its line     the load joins the MSHR, the bundle is squashed and
                                              runs again after the install
a DRAM store and the fill of its line         the store bytes go into the MSHR and win over the
                                              fill data
a DRAM store miss that needs an MSHR and an   the store waits, and from the next cycle on it goes
EX2 DRAM load that may allocate one, in the   ahead of the loads, which see its MSHR and its set
same set or for the last free MSHRs           as taken
a fill and a write-back of one line           the read is issued after the B response of the write
a walk and an MSHR filling a line of the      the walk starts after the install
range
a DRAM miss in the range of a running walk    the MSHR is allocated after the walk ends
DC_CMD written while a walk runs              dropped
I-cache demand miss and D-cache read on the   they take turns, a prefetch yields to one
cache master                                  D-cache read and then takes its turn
I-cache demand miss and a presented prefetch  the prefetch request holds until its handshake,
read request                                  the demand request follows it
I-cache range invalidate and a fill of a      the fill is poisoned, its words are never
covered line                                  installed, fetch misses again
core START and an OVL_COMMIT invalidate       the OVL_COMMIT range is walked first, BUSY stays
                                              set until the core range is done
REPART and a fill into a way that changes     the fill is installed first, then the way is
                                              invalidated and handed over
a fetch invalidate (I-cache range or          fetch drops all words it holds and starts again
OVL_COMMIT) against fetch                     at the next bundle decode has not taken, clears
                                              both loop buffers and drops the BTB entries of
                                              branches in the range one cycle later. The
                                              commit stage then redirects at the next bundle
                                              boundary, and the invalidate is done after it
an interrupt and a trap of the same bundle    the interrupt is taken, the bundle runs again
                                              after RETI
an interrupt and a bundle held in EX2 (load   the interrupt is taken at once, the held bundle
replay, register access, full store buffer)   is dropped and runs again after RETI
an edge source raised and cleared in a cycle  it stays pending
two pending sources                           the lower priority number is taken, and between
                                              equal priorities the lower source number
a more urgent source arriving while a less    the less urgent one may be entered first, and
urgent one is being chosen                    the more urgent one then preempts it
RETI and older stores to the core-local       RETI waits at issue until those stores have
block                                         left the store buffer and taken effect
RETI with no running level                    traps ILLEGAL with slot 2
an interrupt while RETI waits at issue        the interrupt is taken if it is more urgent than
                                              the running level, and RETI runs again after it
DCTRL.IRQ written while the core is halted    source 24 becomes pending and is taken after
                                              RESUME
one bundle hitting a watchpoint with IRQ and  the core halts after the bundle, and source 24
one without                                   is pending when it resumes
an interrupt and a debugger halt or           the interrupt is taken first, and no interrupt is
breakpoint at one bundle boundary             taken while the core is halted or stepping
MPU_COMMIT against a bundle in EX2            the bundle is checked against the old set, the
                                              switch follows it and all younger bundles are
                                              fetched again
core or host write to the active MPU set      dropped
core and host writes to one MPU register in   the host write is kept
one cycle
core store to the MPU shadow set still in     checked against the set that is active when it
the store buffer at MPU_COMMIT                drains
debugger halt against a bundle in EX2         the bundle commits or traps, then the core halts
breakpoint and another debug event on one     the breakpoint wins and the bundle does not run
bundle
debug reset while the core is halted          the halt request clears and the core resumes
debug reset while a step runs                 the step ends after its bundle, and the core
                                              runs on
debug reset with a MEM_DATA access accepted   the access finishes before the reset asserts,
                                              and the transfer is answered once after the
                                              reset (Debug unit microarchitecture, Debug
                                              reset)
============================================  ===================================================
