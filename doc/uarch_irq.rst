Interrupt controller
====================

mz_irq collects the 64 sources, keeps their enables, priorities and pending
bits, chooses one candidate in a two-stage pipeline and holds the stack of
running levels. It sits in mz_dsp on the core reset and answers the core-local
register block at 0x1000. The commit stage of the core decides when the
candidate is taken, so entry is precise and bundle-atomic like a trap.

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
same cycle, so an event is never lost.

A source requests when it is pending and enabled.

Choice
------

The most urgent request has the lowest priority number, and between equal
priorities the lowest source number wins. The choice is registered twice:

- stage 1 splits the sources into eight groups of eight and registers, for each
  group, whether it requests, the best priority and the index of the winner.
- stage 2 picks the best of the eight group winners and registers the
  candidate: valid, source, priority and a one-hot copy of the source.

The stages do not look at the running level. The best request has the lowest
priority of all, so when it cannot be taken no other request can.

A candidate is two cycles old, so the take check is made against the current
state:

- the candidate's one-hot source ANDed with the pending and enable bits of
  this cycle is not zero, so a source cleared or disabled in the meantime is
  never taken.
- the candidate's priority is lower than the running level of this cycle.
- a write to any IRQ_PRIO register clears both stages, because a candidate
  carries the priority it was chosen with.

irq_pending_o is the result of that check. The commit stage adds STATUS.IE, the
run state and the core-reset sequence.

A request that arrives while a less urgent candidate is in the stages does not
stop it. The less urgent source is entered first and the more urgent one
preempts it at most two cycles later, before its first bundle issues.

Level stack
-----------

The stack is a flop per level for the saved PC (bits 31:2) and the saved
STATUS, and an eight-bit active mask. The running level is the lowest set bit
of the mask, or 8 when it is empty, and is kept in a register next to the mask.
Entry at level p sets bit p and writes entry p. RETI clears the bit of the
running level. The saved PC and STATUS of the running level go to the core
with the candidate, so RETI reads them in EX2 without a lookup in the core.

A level cannot be entered twice, because entry needs a priority strictly below
the running level, and an assertion checks that the entry's bit is clear.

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
- Stores already in the store buffer drain as usual. Entry never waits for the
  buffer, so eight stores ahead of the handler cost its first store bundle an
  EX2 hold only.

RETI commits as a transfer to the saved PC and restores STATUS, and the ack
pops the level at the same edge. The redirect clears fetch's loop buffers like
any commit-stage redirect, and fetch takes its loop copy again from the
committed loop registers.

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

A doorbell enters at cycle 1 of this table in the cycle after the host writes
A2D_PENDING. A held EX2 bundle, a full store buffer and a DMAC chain in flight
add nothing, because entry waits for none of them.

Known issues
------------

- Source 25 (performance counter) and 27 (command sequencer) have no driver yet
  and are tied low in mz_dsp, as are the DMA, debug and D-cache inputs until
  those units land.
- RETI with no running level is a no-op rather than a trap.
