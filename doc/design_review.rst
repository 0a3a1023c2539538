Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second reading of the plan and the requirements later
added the cases marked R. Each finding below holds for the plan as it was, and
the table gives the fix and the test or run that covers it. "Not yet covered"
means the unit is not built, so the rule is in the specification and the test is
in the test plan.

Findings
--------

=====  ======================================  ==========  =========================================  =============================================
ID     Failing case                            Severity    Fix                                        Covered by
=====  ======================================  ==========  =========================================  =============================================
DR-1   A boot commit waits forever for a DMA   hang, data  A region seals when its transfer wrote     ``boot`` (host writes, OVL_COMMIT region=0,
       transfer that never comes. An overlay   corruption  exactly its length, or when OVL_COMMIT     run), test-host boot case. Overlay with an
       whose read fails half way is sealed or              closes a region with no transfer. An       AXI error and DMA_ABORT during a waiting
       hangs the commit.                                   error or abort leaves it LOADING and       commit: not yet covered (no DMA)
                                                           fails the commit.
DR-2   A load whose fill returns SLVERR        hang        The MSHR records the error and the         not yet covered (no caches)
       replays and misses forever, and a                   replayed load traps. Fetched words from a
       failing fetch beat is executed.                     failing fill trap precisely.
DR-3   REPART removes region 4 under code      hang        REPART is refused while the committed PC   not yet covered (no I-cache); the argument
       running from it.                                    is in region 4 or a transfer into it is    checks run in test-host
                                                           open.
DR-4   A core reset drops DRAM stores held in  data        The sequence blocks new requests, drains   ``reset_core`` and test-host for the
       the store buffer, and cuts a prefetch   corruption  the store buffer, cleans the D-cache,      sequence with TCM stores; the D-cache part
       started after the idle check.                       waits for AXI idle, then resets.           is not yet covered
DR-5   Eight DRAM store misses fill the store  target      Missed store data moves into its MSHR,     not yet covered (no D-cache, no interrupts)
       buffer, so the interrupt handler's      missed      two entries are kept for TCM and register
       first TCM store cannot commit.                      stores, register accesses wait only for
                                                           older TCM and register stores.
DR-6   A load right after a store to the same  data        The load is compared in EX1 against the    ``dr6_store_load``, ``isa_ldst``, test-mem
       address reads the bank before the       corruption  store buffer and the EX2 bundle's stores.
       store reaches the buffer.
DR-7   A mispredicting branch bundle with an   data        An EX1 flush leaves the AGs alone and      ``dr7_ag_branch``, ``random``, the loop
       AG post-modify loses its own update.    corruption  restores loop state from a copy carried    exits after EX1 mispredicts in
                                                           with the branch.                           ``loop_cost``
DR-8   Short loop bodies stall at every back   target      An 8-word buffer per loop feeds the        ``loop_cost`` (bodies of 1 to 6 bundles at
       edge, and an inner loop set up again    missed      aligner, loop set-up is predecoded, the    every start offset, nested, the inner loop
       pays its first pass every time.                     back edge is predicted taken.              set up on every outer pass), test-fetch
DR-9   A write narrower than a macro row       data        Every narrower write is merged or an       ``dr9_store_offsets``, ``host_itcm_offsets``,
       rewrites the rest of the row.           corruption  atomic read-modify-write. D-cache data     test-mem. The D-cache part is not yet covered
                                                           has 32-bit columns.
DR-10  A preempting interrupt waits for the    target      mz_irq saves EPC and status per level in   not yet covered (no interrupt controller)
       handler's prologue, 17 cycles.          missed      hardware and masks only the new level.
DR-11  A DMAC reading its accumulator in EX3   minor       The accumulator is read in DE, and EX3     ``isa_dmac``, ``fir64``
       needs a fourth read port.                           has a late bypass from both multiply
                                                           slots.
DR-12  Two full-scale products sum to 2^47,    data        The sum is kept to 49 bits.                ``isa_dmac``, test-exu
       which wraps a 48-bit sum.               corruption
R-1    A D-cache clean walk passes a line      data        Walks wait for the covered MSHRs and hold  not yet covered (no D-cache); rule in the
       still in an MSHR, so a core reset       corruption  new misses in the range.                   note on units not built yet
       loses a committed store, and an
       invalidate lets an old fill install.
R-2    A loop buffer keeps another loop's      data        Each buffer has a valid bit cleared by     ``loop_restore``, ``loop_cost``, test-fetch;
       code after a handler reuses LOOP0, and  corruption  loop-state writes, invalidates, region     the invalidate and MPU cases wait for
       after an overlay commit.                            changes and MPU switches.                  their units
R-3    A host byte write and a core byte       data        The DTCM read-modify-write is atomic and   ``dtcm_rmw``, test-mem, Murphi store-path
       store to one DTCM word lose one of the  corruption  keeps the system port's bound.             model
       two bytes.
R-4    A failed store-miss fill loses the      data        The fill raises the imprecise bus-error    not yet covered (no D-cache)
       store silently and leaks its MSHR       corruption, interrupt and frees the MSHR. A failed
       until the core hangs.                   hang        load's MSHR is freed when its bundle is
                                                           abandoned.
R-5    A core reset returns converted ways to  data        The way map and region 4's path are in     not yet covered (no I-cache); rule in the
       the cache while region 4 stays LIVE.    corruption  the system reset domain.                   interface specification
R-6    The asynchronous assertion of the       data        The assertion is synchronized as well,     not yet covered (no debug unit); rule in the
       debug reset leaves a partly cleared     corruption  after PREADY is held low and an accepted   interface specification
       request that mz_tcm samples.                        access finishes.
=====  ======================================  ==========  =========================================  =============================================

The budget reviewer also found that the queue rule sustains 3-word bundles only
because it uses the aligner's drain of the same cycle. It is the one same-cycle
path in the pipeline, ``straight`` measures the rate, and its timing is in the
implementation note.
