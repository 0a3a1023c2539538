Design review
=============

The design was reviewed before any RTL was written, from the requirements and
the first design notes alone. The review worked concrete cases through the
notes and reported the faults it could show. A later second reading of the
notes and the requirements added the cases marked R. R-7 and the later R cases
were found in the RTL and hold for it. The other findings hold for the design
as it was written at the time.

The table gives the fix of each finding and the tests or runs that check it.
The lockstep tests named are all in ``dv/tests/suite.txt``, and the unit
testbenches run in ``make test``. The harness tasks and ``formal-sim`` run in
``make formal``, and the mutation rows in ``make mutants-ci``. All of these are
part of CI. The one check outside CI is the store path Murphi model of R-3,
which runs with ``make model``.

Findings
--------

=====  ======================================  ==========  =========================================  =============================================
ID     Failing case                            Severity    Fix                                        Checked by
=====  ======================================  ==========  =========================================  =============================================
DR-1   A boot commit waits forever for a DMA   hang, data  A region seals when its transfer wrote     ``boot`` (host writes, OVL_COMMIT region=0,
       transfer that never comes. An overlay   corruption  exactly its length, or when OVL_COMMIT     run), test-host boot case, test-host
       whose read fails half way is sealed or              closes a region with no transfer. An       (OVL_LOAD, DMA_ABORT, a commit failing with
       hangs the commit.                                   error or abort leaves it LOADING and       ABORTED), test-dma (read errors of chained
                                                           fails the commit.                          transfers, aborts of overlay and chained
                                                                                                      transfers),
                                                                                                      ``overlay_playback``, ``dma_overlay`` (an AXI
                                                                                                      error half way, the commit fails with
                                                                                                      TRANSFER), ``dma_abort_commit`` (DMA_ABORT
                                                                                                      during a waiting commit)
DR-2   A load whose fill returns SLVERR        hang        The MSHR records the error and the         test-dcache (LOAD_BUS after the replay, at
       replays and misses forever, and a                   replayed load traps. Fetched words from a  most 40 replays, the MSHR freed when the
       failing fetch beat is executed.                     failing fill trap precisely.               bundle is abandoned) and ``dcache_errors``
                                                                                                      for loads, ``icache_errors`` (one FETCH_BUS,
                                                                                                      a clean replay, a failing prefetch dropped)
                                                                                                      for fetch
DR-3   REPART removes region 4 under code      hang        REPART is refused while the committed PC   ``icache_repart`` (PC in region 4) and
       running from it.                                    is in region 4 or a transfer into it is    ``dma_abort_commit`` (transfer into region 4
                                                           open.                                      open), test-host (the argument checks)
DR-4   A core reset drops DRAM stores held in  data        The sequence blocks new requests, drains   ``reset_core`` and test-host for the sequence
       the store buffer, and cuts a prefetch   corruption  the store buffer, cleans the D-cache,      with TCM stores, test-dcache for the clean
       started after the idle check.                       waits for AXI idle, then resets.           (DRAM equal to every store once the D-cache
                                                                                                      is idle), ``dcache_reset`` for DRAM traffic
                                                                                                      at a core reset in lockstep. For the cut
                                                                                                      prefetch ``reset_core_dram`` (straight DRAM
                                                                                                      code, so demand fills and next-line
                                                                                                      prefetches run when the reset comes) and
                                                                                                      ``reset_core_events`` (resets timed on an
                                                                                                      open I-cache fill) check that no read is open
                                                                                                      on the cache master once the core is held
DR-5   Eight DRAM store misses fill the store  target      Missed store data moves into its MSHR,     test-mem (DRAM store bursts fill the 6 DRAM
       buffer, so the interrupt handler's      missed      two entries are kept for TCM and register  entries while TCM stores among them commit),
       first TCM store cannot commit.                      stores, register accesses wait only for    and for the interrupt ``irq_latency`` (a
                                                           older TCM and register stores.             handler whose first bundle stores to the
                                                                                                      DTCM, entered behind DRAM store misses in 7
                                                                                                      cycles)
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
       rewrites the rest of the row.           corruption  atomic read-modify-write. D-cache data     test-mem, test-dcache (the history of every
                                                           has 32-bit columns.                        byte written back)
DR-10  A preempting interrupt waits for the    target      mz_irq saves EPC and status per level in   ``irq_latency`` (all 28 preemption pairs,
       handler's prologue, 17 cycles.          missed      hardware and masks only the new level.     7 cycles each), ``irq_random``, test-irq
DR-11  A DMAC reading its accumulator in EX3   minor       The accumulator is read in DE, and EX3     ``isa_dmac``, ``fir64``
       needs a fourth read port.                           has a late bypass from both multiply
                                                           slots.
DR-12  Two full-scale products sum to 2^47,    data        The sum is kept to 49 bits.                ``isa_dmac``, test-exu
       which wraps a 48-bit sum.               corruption
R-1    A D-cache clean walk passes a line      data        Walks wait for the covered MSHRs and hold  test-dcache (walks during traffic, lines
       still in an MSHR, so a core reset       corruption  new misses in the range.                   invalidated after DRAM changed behind them),
       loses a committed store, and an                                                                ``dcache_walk``, and for the interrupt
       invalidate lets an old fill install.                                                           ``dcache_r1`` (a squashed load's line
                                                                                                      rewritten by the AXI memory or the DMA,
                                                                                                      invalidated and read by the handler)
R-2    A loop buffer keeps another loop's      data        Each buffer has a valid bit cleared by     ``loop_cost`` (a handler that runs its own
       code after a handler reuses LOOP0, and  corruption  loop-state writes, invalidates, region     LOOP0 nest and restores the loop by MTC),
       after an overlay commit.                            changes and MPU switches. The MPU switch   ``loop_restore``, test-fetch (random
                                                           is a commit-stage redirect, and buffered   invalidates), ``loop_overlay`` (OVL_COMMIT
                                                           words are checked on their F1 address.     replaces a buffered body while its loop
                                                                                                      spins in it, then the loop is set up again
                                                                                                      at the same start), ``mpu_faults`` (a switch
                                                                                                      under a buffered loop)
R-3    A host byte write and a core byte       data        The DTCM read-modify-write is atomic and   ``dtcm_rmw``, test-mem, and the store path
       store to one DTCM word lose one of the  corruption  keeps the system port's bound.             Murphi model (``make model``), which is not
       two bytes.                                                                                     part of CI
R-4    A failed store-miss fill loses the      data        The fill raises the imprecise bus-error    test-dcache seeds 2 and 3 (interrupt with
       store silently and leaks its MSHR       corruption  interrupt and frees the MSHR. A failed     the line address, every MSHR free at the end),
       until the core hangs.                   and hang    load's MSHR is freed when its bundle is    ``dcache_errors`` (a failing store-miss fill
                                                           abandoned.                                 shown in DC_ERR with its line)
R-5    A core reset returns converted ways to  data        The way map and region 4's path are in     ``region4`` (code in region 4 runs again
       the cache while region 4 stays LIVE.    corruption  the system reset domain.                   after a core reset), ``icache_repart``,
                                                                                                      test-icache
R-6    The asynchronous assertion of the       data        The assertion is synchronized as well,     ``debug_reset_halted`` (the core halted, AP
       debug reset leaves a partly cleared     corruption  after PREADY is held low and an accepted   writes and a debugger write in flight, an
       request that mz_tcm samples.                        access finishes.                           APB access in the first cycle after),
                                                                                                      ``reset_mixed_debug``, test-debug
R-7    After DMA_ABORT the AP cannot learn     missing     The host register block shows STATUS and   ``host_dma_view`` (BYTES against the landed
       how many bytes landed, nor how an       feature     BYTES of every channel, read-only, at      prefix after DMA_ABORT, a channel waiting on
       OVL_LOAD transfer ended, because the                DMA_STATUS[n] and DMA_BYTES[n] (0x200 +    FRAME, one still running, and an OVL_LOAD
       DMA channel registers are core-only.                8n).                                       read error), test-host, test-dma
R-8    A driver cannot probe which block and   missing     ID (part, release 1.0) and CONFIG (memory  ``host_id`` (host and core reads against the
       build it talks to before it uses it.    feature     and cache sizes, channels) read the same   specified values, the model computes the
                                                           from the host and the core.                core's), test-host
R-9    An I-cache prefetch counts as a miss,   minor       Counters 5 and 6 count demand misses       ``debug_perf_miss`` (six D-cache misses
       so the miss counter overstates what                 only, and counter 8 counts I-cache         exactly, code lines read once as a demand
       fetch waited for.                                   prefetches.                                miss or a prefetch), test-debug
R-10   The synchronized system reset reaches   timing      The TCM ports open from a flop set after   ``make elab`` (reset nets reach only reset
       data logic in mz_dtcm and mz_tcm, and               the reset, and the debug reset flop takes  pins, synchronizers and reset gates),
       the debug reset flop holds its own                  the next state only.                       test-mem, test-debug, ``reset_*``,
       value, so reset nets feed data paths.                                                          ``debug_reset_halted``
R-11   OVL_COMMIT ends after its I-cache       data        Every I-cache range invalidate, from       ``ovl_commit_stale`` (a load miss holds the
       invalidate while bundles that decode    corruption  OVL_COMMIT or IC_INV_CTRL, ends only       routine's first bundle in decode while
       took from the old lines wait in                     after the commit stage has redirected      OVL_COMMIT invalidates its rewritten line),
       decode, and they retire afterwards                  fetch at a bundle boundary. BUSY falls     test-icache (BUSY and the sequencer's done
       with the old code.                                  after it, and no ISYNC is needed.          wait for the refetch), ``ic_inv_stale``
                                                                                                      (core range invalidate, no ISYNC)
R-12   MPU_COMMIT during the core-reset        protection  The sequencer holds the switch request     ``mpu_core_reset`` (MPU_COMMIT written at 37
       sequence leaves set 0 or the named set              back while CORE_STATUS.RESETTING is set    offsets after the RESET write, with the core
       active, depending on whether the                    and asks again in the first cycle after    running and held)
       switch came before or after the reset.              the core reset, so the named set is
                                                           always active after the sequence.
R-13   A loop buffer group that starts in the  target      The second BTB read of the last set is     ``loop_cost`` (jumps in buffered bodies that
       last BTB set reaches a taken branch in  missed      made in set 0 under the next tag, so       start in the last block of a 512-byte range,
       the next block, which is never looked               every word a buffer replays is looked      299 predicted jumps with no extra cycle)
       up, so the branch mispredicts on every              up.
       buffered pass.
R-14   Store misses to new lines refill MSHRs  hang        Ready MSHRs are installed in turn from     task stores of the dcache_mshr harness
       0 to 2 as soon as they are freed, and               the one after the last installed, so a     (``install_turn`` and ``free_bound``, bounded
       the installer always takes the                      ready MSHR waits for at most three other   at depth 64) and ``formal-sim`` at the design
       lowest-numbered ready MSHR, so MSHR 3               installs.                                  sizes, both in ``make formal``, and
       waits with its fill complete without                                                           test-dcache
       bound.
R-15   A load that the MPU refuses, to a       protection  The LSU sets ``dc_load_use_o`` only for a  ``mpu_bus_load`` (refused loads of uncached
       DRAM line that misses the D-cache,                  load that its EX2 check allows, so a       DRAM lines in both slots and beside an
       allocates an MSHR and reads the line                refused load allocates and joins no MSHR   allowed miss in one bundle, no AR that covers
       on the cache AXI master before its                  and starts no fill or write-back. A        a refused line), ``random_mpu`` (faulting
       bundle traps, and the line is                       refused store never enters the store       probes to uncached DRAM lines), test-dcache
       installed.                                          buffer.                                    (refused loads alone and beside allowed ones,
                                                                                                      no AR or AW to their lines), mutation row M56
                                                                                                      in ``make mutants-ci``
R-16   A fetch that the MPU refuses starts an  protection  Fetch registers its F1 check into F2, and  ``mpu_bus_fetch`` (branches to refused DRAM
       I-cache demand fill, because the                    the I-cache starts no fill for a miss      lines that are not cached, no AR covering
       request does not wait for the check. A              whose F2 flop is set. F2 takes a refused   one), ``random_mpu`` (faulting probes to
       branch or a wrong-path prediction into              block without an answer. A prefetch        uncached DRAM lines), test-icache (refused
       refused DRAM code reads it on the                   starts only when two checks in the         misses and prefetches in user and supervisor
       cache AXI master, where another                     I-cache allow both granules of its line.   mode, every demand read at an allowed block
       master's firewall or device sees it,                                                           and every prefetch on an allowed line),
       and the next-line prefetch can read a                                                          ``mpu_bus_prefetch`` (permitted code on the
       refused line.                                                                                  last words below refused lines, run straight
                                                                                                      and entered cold, in user and supervisor
                                                                                                      mode, no AR covering a refused line),
                                                                                                      mutation row M55 in ``make mutants-ci``
R-17   A DRAM store miss that needs a new      hang        None needed. A store refused this way      task progress of the dcache_mshr harness
       MSHR is refused while an EX2 load of                goes ahead of the loads from the next      (``store_progress``, a full proof with both
       its set may allocate. If it were                    cycle and keeps that place until it is     slots missing in every cycle the install
       refused again whenever loads of its                 taken, so it takes the first MSHR that is  engine allows) and ``formal-sim``, both in
       set arrive, it would stall the store                free for it (D-cache, Stores).             ``make formal``, the assertion
       buffer and the core behind it.                                                                 ``store_taken_when_free`` of mz_dcache_mshr,
                                                                                                      test-dcache (store pressure phase)
R-18   A DRAM store that hits is refused in    hang        A hit store refused for a load on its      test-dcache (hit store phase, both slots
       every cycle in which a granted EX1                  columns arms ``store_clashed_q``, and a    reading the head store's row in most cycles,
       load uses one of its columns, and                   second such refusal sets                   no refused hit store passed over in a second
       nothing puts it ahead of the loads. A               ``store_ahead_q`` with its columns. EX1    cycle with room), the assertion
       loop reading those columns in every                 loads on those columns are then refused    ``hit_store_taken_when_free`` of mz_dcache
       cycle holds the store and the store                 until it is taken, so it is taken by the
       buffer behind it until the loop ends.               second cycle with room after its first
                                                           refusal (D-cache, Stores).
=====  ======================================  ==========  =========================================  =============================================

The review also found that the queue rule sustains 3-word bundles only
because it uses the drain of the aligner in the same cycle. This is the one
same-cycle path in the pipeline. ``straight`` measures the rate (``make test
TEST=straight``), and the path is described in Fetch microarchitecture, Queue
and block register.
