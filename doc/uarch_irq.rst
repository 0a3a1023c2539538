Interrupt controller
====================

mz_irq collects the 64 sources, keeps their enables, priorities and pending
bits, chooses one candidate in a two-stage pipeline and holds the stack of
running levels. It is placed in mz_dsp on the core reset and answers the
core-local register block at 0x1000. The commit stage of the core decides when
the candidate is taken, which makes entry precise and bundle-atomic like a trap.

==================  =================================================================
Module              Contents
==================  =================================================================
mz_irq              input sampling, pending bits, registers, level stack, take check
mz_irq_arb          two-stage choice of the most urgent pending and enabled source
==================  =================================================================

Ports
-----

==================  =====  ===============  ==========================================
Port                Dir    Type             Use
==================  =====  ===============  ==========================================
irq_i               in     logic [31:0]     level sources 32 to 63
a2d_pending_i       in     logic [15:0]     A2D_PENDING of mz_host, sources 0 to 15
dma_irq_i           in     logic [7:0]      edge sources 16 to 23
internal_irq_i      in     logic [7:0]      edge sources 24 to 31
creg_req_i          in     creg_req_t       core-local register bus, block 1
creg_rsp_o          out    creg_rsp_t       answered in the cycle of the request
irq_pending_o       out    logic            a legal candidate exists, IE not applied
irq_req_o           out    mz_irq_req_t     candidate, running level, top of stack
irq_ack_i           in     mz_irq_ack_t     entry taken or RETI committed
==================  =====  ===============  ==========================================

Sources
-------

irq_i is registered once at the input. The doorbells come straight from the
A2D_PENDING flops, which are already registered. An edge source has a flop of
its last input value and a sticky pending flop. Entry clears the pending bit of
the source taken, and W1C clears any of them. A set wins over a clear in the
same cycle, and no event is lost.

A source requests when it is pending and enabled.

The internal sources are wired in mz_dsp. Each is a flop in its unit, and mz_irq
sees no combinational path from another block.

======  ===============================  ==================================
Source  Driver                           Input
======  ===============================  ==================================
24      mz_debug ``irq_o``               DCTRL.IRQ write or watchpoint hit
25      mz_debug ``perf_irq_o``          level, PERF_OVF and PERF_IRQ_EN
26      mz_dcache ``bus_err_irq_o``      imprecise bus error
27      mz_host ``cmd_ended_o``          pulse as CMD_STATUS.DONE rises
28-31   none, tied low                   IRQ_SET0 only
======  ===============================  ==================================

The edge inputs of sources 16 to 31 are also copied into trace_o.irq of mz_dsp.
The lockstep model follows the edge sources from the trace.

Choice
------

The most urgent request has the lowest priority number, and between equal
priorities the lowest source number wins. The choice is registered twice:

- Stage 1 splits the sources into eight groups of eight and registers, for
  each group, whether it requests, the best priority and the index of the
  winner.
- Stage 2 picks the best of the eight group winners and registers the
  candidate (valid, source, priority and a one-hot copy of the source).

The stages do not look at the running level. The best request has the lowest
priority number of all, and when it cannot be taken, no other request can.

Because a candidate is two cycles old, the take check is made against the
state of the current cycle:

- The one-hot source of the candidate ANDed with the pending and enable bits
  of this cycle is not zero. A source cleared or disabled in the meantime is
  not taken.
- The priority of the candidate is lower than the running level of this
  cycle.
- A write to any IRQ_PRIO register clears both stages, because a candidate
  carries the priority it was chosen with.

irq_pending_o is the result of that check. The commit stage adds STATUS.IE, the
run state and the core-reset sequence.

A request that arrives while a less urgent candidate is in the stages does not
stop it. The less urgent source is entered first and the more urgent one
preempts it at most two cycles later, before its first bundle issues.

Level stack
-----------

The stack is a flop per level for the saved PC (bits 31:2) and the saved STATUS,
and an eight-bit active mask. The running level is the lowest set bit of the
mask, or 8 when it is empty, and is kept in a register next to the mask. Entry
at level p sets bit p and writes entry p. RETI clears the bit of the running
level. The saved PC and STATUS of the running level go to the core with the
candidate, and RETI reads them in EX2 without a lookup in the core.

A level cannot be entered twice, because entry needs a priority strictly below
the running level. An assertion checks that the bit of the entry is clear.

Entry in the pipeline
---------------------

mz_commit takes the entry in any cycle where irq_pending_o and STATUS.IE are
set, the core runs and no core-reset sequence is under way. It does not wait
for a bundle in EX2 and it does not wait for the LSU hold.

- The bundle in EX2, held or not, is dropped with DE and EX1, and the LSU gets
  flush_i, which ends a load replay, a register access and a wait for store
  buffer room.
- The interrupted PC is the committed PC register, which always equals the
  address of the bundle in EX2 when there is one (an assertion checks this).
- STATUS.USER is cleared, committed_pc_o and the fetch redirect go to
  ``VBASE + 16 * source``, and the retire record of the entry leaves in the
  next cycle like any other.
- Stores already in the store buffer drain as usual. Entry does not wait for
  the buffer, and eight stores ahead of the handler cost its first store
  bundle only an EX2 hold.

RETI commits as a transfer to the saved PC and restores STATUS, and the ack
pops the level at the same edge.

DE holds a RETI bundle while EX1 or EX2 holds a bundle with a store or the
store buffer is not empty. A W1C store of the handler leaves the buffer and
clears its pending bit at one edge, and RETI issues in the next cycle at the
earliest. The level is popped at least three cycles after the clear,
and because the candidate check reads the pending bits of this cycle, the
cleared source is not taken again. The wait is at DE and not in EX2, to avoid a
commit-stage hold that the issue stage would not see. An entry still flushes
DE while RETI waits.

RETI with no running level traps ILLEGAL in mz_commit, as a slot 2 cause next
to PRIVILEGE, and pops nothing.

An assertion in mz_issue (``reti_after_store_drain``) checks that the store
buffer is empty in each cycle a RETI commits. All lockstep tests with a
handler run with it.

Fetch sees the entry and RETI redirects like any other commit-stage redirect.
Where its loop prediction after them is wrong, the commit stage repairs it as
usual, because the loop registers are architectural and entry leaves them
alone.

WFI sets the wait flag at its commit unless irq_pending_o is already set, and
irq_pending_o clears it. DE issues nothing while the flag is set.

Latency
-------

The cycle in which irq_i rises is cycle 0.

=====  =================================================================
Cycle  Step
=====  =================================================================
1      irq_i registered, source pending
2      stage 1, group winners registered
3      stage 2, candidate registered, take check, commit-stage redirect
4-7    fetch from ITCM, queue, align and decode
7      first handler bundle issues
=====  =================================================================

The host sets A2D_PENDING three cycles after it accepts the doorbell write, and
the doorbell is pending in that cycle, so its first handler bundle issues nine
cycles after the write is accepted. A held EX2 bundle, a full store buffer and a
DMAC chain in flight add nothing, because entry waits for none of them. A
request that meets a write to IRQ_PRIO waits up to two more cycles, because the
write clears the stages.

Verification
------------

``make test-irq`` runs tb_mz_irq on seeds 1 to 3 for 200,000 cycles each. The
testbench drives all source groups at random, makes random register reads and
writes (reserved offsets included), and plays the core by taking candidates
and returning at random. Its model keeps the pending, enable, priority and
stack state from the rules above and checks in each cycle:

- irq_pending_o and the source equal the best request of the model two cycles
  earlier, checked against the pending, enable and level of this cycle, with
  no candidate after a priority write
- each candidate is pending, enabled and of a priority below the running level
- ILEVEL, the saved PC and STATUS of the running level, and each register
  read and its error flag

A ladder phase raises eight sources of falling priority one by one, and all
levels nest. The run fails when a seed makes fewer than 1,000 entries, 100
preemptions or 1,000 reads, does not reach all eight levels, or does not set
and clear an edge source in one cycle.

=====  ========  ============  ========  ===========  =======
Seed   Entries   Preemptions   Returns   Max depth    Errors
=====  ========  ============  ========  ===========  =======
1      10,397    2,992         10,389    8            0
2      10,403    3,219         10,395    8            0
3      10,445    2,838         10,437    8            0
=====  ========  ============  ========  ===========  =======

Four hand-planted faults in mz_irq and mz_irq_arb were each caught within
50,000 cycles of seed 1:

- a tie that goes to the higher source
- a priority write that does not clear stage 2
- a clear that wins over a set
- a wrong running level with an empty stack

At the top level, the interrupt tests of the lockstep suite (``irq_wfi`` to
``irq_pending_poll`` in dv/tests/suite.txt) run programs with handlers and
take interrupts from all source groups. The checker follows each entry with
the copy of mz_irq in the model (Verification, Interrupts).

Synthesis
---------

We synthesized mz_irq alone with ``make synth UNIT=mz_irq`` (ASAP7, slow
corner, ports at 30% of the period). Setup and hold are met and no latch is
inferred.

============================  ==================================================
Item                          Result
============================  ==================================================
cells, area                   4,757 cells, 650 um2
flops                         719
worst register to register    2,081 ps slack, stage 1 to the one-hot candidate
irq_pending_o                 arrives 410 ps after the clock
worst input to output         714 ps slack, register offset to read data
worst hold                    31 ps slack
============================  ==================================================

Known issues
------------

- RETI waits for all stores in the buffer, not only for stores to the
  core-local block. A handler that ends with DRAM stores returns later than
  it needs to.
