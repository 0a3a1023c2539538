Debug unit microarchitecture
============================

mz_debug connects the debugger to the DSP. It is placed behind the 4 KB APB
port in the debug reset domain and provides run control (halt, resume and
single step by bundle), four instruction breakpoints, two data watchpoints,
access to the core registers while the core is halted, access to the TCMs
through the system port (requester SysSrcDebug), and nine performance counters.

Run control lives in two places. mz_debug keeps what the debugger asked for,
and the commit point turns it into commit-stage events, in the same way as an
interrupt or an MPU set switch. The breakpoint and watchpoint compares and the
halt and step state are held in mz_commit_debug, a module of mz_commit. A halt
is always taken at a bundle boundary.

Run control
-----------

The debugger halts the core by writing HALT. mz_debug then holds its halt
request until RESUME. The commit stage takes the request after the next bundle
that commits or traps, or at once when EX2 is empty (a WFI wait, a core with
nothing to issue). It flushes DE and EX1, redirects fetch to the next PC and
blocks issue. DPC then holds that next PC, which is also the committed PC the
host sees.

- RESUME drops the halt request. The core redirects fetch to DPC and issues
  again. Where HALT and RESUME are written together, HALT wins.
- STEP, while halted, lets one bundle issue from DPC. The core halts again
  after that bundle commits or traps. A step retires one bundle, or takes its
  trap and stops at the trap vector. A bundle squashed to wait for a D-cache
  fill runs again within the same step. STEP written together with HALT or
  RESUME is ignored, and the other bit acts alone.
- HALT, STEP and RESUME written while a step runs are ignored, and the core
  halts after the stepped bundle. The exception is a RESUME written in the
  cycle in which that bundle commits or traps, which resumes the core in the
  cycle after the halt.
- No interrupt is taken while the core is halted or while a step runs. A
  pending interrupt is taken after RESUME, at the first bundle boundary.
- A halt ends a WFI wait. After RESUME the core runs on from the bundle after
  the WFI.
- CORE_STATUS.HALTED reads 1 from the cycle the halt is taken until the
  resume redirect, and at no other time.

HALT, STEP and RESUME while the core is not running (held after reset or in a
core reset) have no effect on the core. A halt request that is still held when
RUN starts the core is taken at the first bundle boundary.

Debug events
------------

=================  ===================================  ==================================
Event              Condition                            Core state after it
=================  ===================================  ==================================
halt request       HALT written                         halted after the bundle in EX2
step done          the stepped bundle left EX2          halted after it
breakpoint b       EN set and the PC of the EX2 bundle  halted before the bundle, which
                   equals BP_ADDR[b]                    writes nothing and is not retired
watchpoint w       a load (R) or store (W) of the       halted after the bundle, which
                   bundle, in slot 1 or 2, with         commits
                   ``(addr & MASK) == (ADDR & MASK)``,
                   IRQ clear
BKPT               BKPT_EN set                          the bundle commits with BKPT as a
                                                        NOP, halted after it
=================  ===================================  ==================================

The first bundle after RESUME or STEP is not stopped by a breakpoint on its
PC, even when it is squashed for a D-cache replay and runs again. A debugger
can therefore leave a breakpoint without clearing it. A watchpoint compares
the data address of the access, and a bundle that traps sets off no
watchpoint. With BKPT_EN clear, BKPT traps with BREAKPOINT as Instruction set
defines it.

Where several events meet on one bundle, a breakpoint wins, because the bundle
does not run. The others all halt after the bundle, and DSTATUS.CAUSE reports
the first of step, watchpoint, BKPT and halt request.

APB registers
-------------

All registers are 32 bits. A write with PSTRB other than 0xF, and any access
to a reserved offset, gets PSLVERR and changes nothing. Bits not named read as
zero.

==========  ===========  ====  ===============================================================
Offset      Name         RW    Contents
==========  ===========  ====  ===============================================================
0x000       DCTRL        RW    bit 0 HALT, 1 RESUME, 2 STEP, 3 IRQ (write 1, read 0), bit 8
                               BKPT_EN
0x004       DSTATUS      R     bit 0 HALTED, 1 RUNNING, 2 MEM_ERR (W1C), bits 6:4 CAUSE
0x008       DPC          RW    next PC of a halted core, bits 1:0 zero
0x010       REGSEL       RW    bits 7:0 register, 0 to 31 for r0 to r31, 32 to 35 for
                               i0 to i3, 64 + cr for control register cr
0x014       REGDATA      RW    the selected register, while halted
0x020+4b    BP_ADDR[b]   RW    b = 0 to 3, bit 0 EN, bits 31:2 bundle address
0x040+16w   WP_ADDR[w]   RW    w = 0 or 1, data address
0x044+16w   WP_MASK[w]   RW    address bits compared
0x048+16w   WP_CTRL[w]   RW    bit 0 R, bit 1 W, bit 2 IRQ
0x080       MEM_ADDR     RW    TCM address of the next MEM_DATA access, bits 1:0 zero
0x084       MEM_DATA     RW    32-bit TCM read or write at MEM_ADDR, then MEM_ADDR += 4
0x0C0       PERF_CTRL    RW    bit 0 EN, bit 1 CLEAR (write 1, read 0)
0x0C4       PERF_OVF     W1C   bit c, counter c wrapped
0x0C8       PERF_IRQ_EN  RW    bit c, counter c raises the overflow interrupt
0x100+4c    PERF_CNT[c]  RW    c = 0 to 8, counter value
==========  ===========  ====  ===============================================================

DSTATUS.RUNNING reads as CORE_STATUS.RUNNING, so it is 1 while the core is
halted. DSTATUS.CAUSE keeps the cause of the last halt until the next one.

=====  =============
CAUSE  Last halt
=====  =============
0      none
1      halt request
2      step
3      breakpoint
4      watchpoint
5      BKPT
=====  =============

DPC and REGDATA can be written only while the core is halted, and REGDATA read
only then. Other accesses to them get PSLVERR. RESUME and STEP start at the
committed PC, which a DPC write sets. Data and immediate registers are reached
through the ports of slot 0 once EX1 to EX3 are empty, and control registers
through the MTC and MFC paths of the commit stage, which EX2 leaves free while
the core is halted. A control register write keeps the bits an MTC keeps.
REGSEL keeps any value of bits 7:0. A REGDATA access while REGSEL names no
register (36 to 63, 128 and up, a reserved control register), and a REGDATA
write of ILEVEL, get PSLVERR.

MEM_DATA holds PREADY low until the system port answers. An address outside
the ITCM and DTCM, and a write that the TCM refuses (an ITCM region that is
not LOADING), get PSLVERR and set DSTATUS.MEM_ERR, which a write of 1 to bit 2
of DSTATUS clears. MEM_ADDR increments after each access, failed or not.

Monitor interrupt
-----------------

A write of 1 to DCTRL.IRQ raises interrupt source 24 of the core without
halting it, for a debug monitor that runs as an interrupt handler. The bit is
a flop that is set by the write and cleared in the next cycle, and it drives
``irq_o``. APB needs two cycles per transfer, and two writes always give two
edges. The bit is independent of HALT, RESUME and STEP in the same write. A
write while the core is halted makes the source pending, and it is taken after
RESUME like any other pending source.

A watchpoint with WP_CTRL.IRQ set does not halt the core. When a bundle that
hits it commits, mz_commit sends ``wp_irq`` in mz_dbg_rsp_t for that cycle,
and the same flop raises source 24 in the next cycle. The bundle and the later
ones run on, and the handler starts a few bundles after the access. Hits
in back-to-back bundles keep the flop high and give a single edge, and the
monitor must treat one entry as one or more events. A hit on a watchpoint
without IRQ in the same bundle still halts the core.

Performance counters
--------------------

=====  =========================================================================
c      Counts one per cycle of
=====  =========================================================================
0      the clock, while the core runs and is not halted
1      a bundle that commits (not traps)
2      DE holding a bundle that waits for an operand
3      EX2 held by the LSU (bank conflict, replay, register access, full buffer)
4      DE empty while the core runs and is not halted or in WFI
5      an I-cache demand miss started (a read with ARID bit 2 clear)
6      a D-cache demand miss started (a fill read, load or store miss)
7      a trap taken
8      an I-cache prefetch started (a read with ARID bit 2 set)
=====  =========================================================================

A fetch that finds its line in a line buffer, whether a prefetch filled it or
is still filling it, is no miss. A line of straight code is counted once, in
counter 5 or in counter 8. A prefetch that is withdrawn before its read
goes out counts nowhere, and the demand miss that takes its buffer counts in
counter 5. The D-cache has no prefetch, and all reads it makes on the cache
master are demand fills.

Counters run while PERF_CTRL.EN is set. A counter that wraps from 0xFFFF_FFFF
to zero sets its PERF_OVF bit, and ``perf_irq_o`` is high while
``PERF_OVF & PERF_IRQ_EN`` is not zero. That output drives interrupt source
25, which becomes pending on each rising edge (Interface specification,
Interrupt registers).

Debug reset
-----------

dbg_presetn_i passes mz_reset_sync, whose output is a request and not yet the
reset. While the request is low, mz_debug:

1. holds PREADY low and accepts no new APB transfer
2. lets an accepted system-port access finish and waits for its response
3. drives its system-port request, its halt request and its step pulse to
   zero
4. asserts its internal reset from a flop in the next cycle

The internal reset is released by the same flop when the request rises. A
transfer offered after the port has closed waits, and it is accepted after the
reset as a new transfer, with the registers at their reset values.

A transfer still open when the port closes is not completed before the reset
and is never taken again, because MEM_ADDR and the other registers no longer
hold the values it was written against. mz_debug notes it in a flop that only
the system reset clears and answers it in the first cycle after the reset:

- a write that was performed before the reset (MEM_DATA, DPC or REGDATA)
  without an error gets PREADY without PSLVERR
- any other transfer, including every read, gets PSLVERR

This answer changes no register. A write therefore lands once, at the address
it named, or the debugger sees an error.

The reset clears the halt request, the breakpoints and the watchpoints. A core
halted by the debugger therefore resumes at DPC when the debug reset asserts.
A step keeps running through the reset and still halts the core after its
bundle. mz_debug counts the end of a step as a debug event only if it sent
that step after its last reset, so the halt request stays clear and the core
resumes in the next cycle.

Lockstep model
--------------

The model follows the retire records through halts, steps and resumes, because
these change no architectural state. The trace carries what the model cannot
see:

- ``trace_o.retire.dbg_halt`` is set on the record of the bundle after which
  the core halted. A BKPT bundle that committed has it set, which tells the
  model that BKPT was a debug entry and not a trap.
- ``trace_o.dbg`` reports each debugger write to DPC or a core register with the
  value kept, while the core is still halted.

Ports of mz_debug
-----------------

=================  =====  ====================  ============================================
Port               Dir    Type                  Use
=================  =====  ====================  ============================================
apb_req_i          in     apb_req_t             APB requester
apb_rsp_o          out    apb_rsp_t
dbg_req_ni         in     logic                 synchronized debug reset request
sys_req_o          out    sys_req_t             system port, requester SysSrcDebug
sys_rsp_i          in     sys_rsp_t
core_o             out    mz_dbg_req_t          run control, breakpoints, register access
core_i             in     mz_dbg_rsp_t          halted, events, register data, counter events
cache_miss_i       in     logic [1:0]           I-cache and D-cache demand miss starts
icache_prefetch_i  in     logic                 I-cache prefetch starts
perf_irq_o         out    logic                 counter overflow interrupt, level
irq_o              out    logic                 DCTRL.IRQ or watchpoint interrupt, source 24
trace_o            out    mz_dbg_trace_t        debugger register writes, to trace_o.dbg
=================  =====  ====================  ============================================
