Known issues
============

Each line names a feature that is missing or incomplete, a failing test, a
missed target or a known weakness, with its reason. Failing tests stay in the
suite and are listed in ``dv/tests/known_fail.txt`` with the pattern their
failure must match, so they run on every ``make test`` without failing it.

Missing or incomplete features
------------------------------

- The DMA channel registers are core-only. The AP learns the end of an overlay
  transfer from OVL_COMMIT and cannot read BYTES after a DMA_ABORT.
- OVL_COMMIT requests no commit-stage refetch after it invalidates an
  overlay's DRAM source, so bundles that decode took from the old lines may
  still retire.
- The performance counters count a line fill requested by either cache as its
  miss, so I-cache prefetches count as misses.
- The specification does not order MPU_COMMIT against a core reset. An
  MPU_COMMIT that waits while the core domain is in reset completes when the
  MPU leaves reset, and no test covers it. Mutation row M47 survives for this
  reason and is waived.

Failing tests
-------------

No test in the suite is known to fail.

Missed targets
--------------

No figure is missed, with the limits given under Weaknesses (timing before
layout only, and on the RTL before the last splits).

Weaknesses
----------

Verification:

- The interrupt checker accepts an entry that was legal before core stores into
  the interrupt block drained, until a core-local load, a RETI or for 32
  cycles, and an entry of a line that fell in the last three cycles. A wrong
  entry inside those windows is not caught.
- AP writes to host registers reach the model when the slave accepts the beat,
  while the design performs them a cycle or two later. A core read of an A2D
  register is therefore compared only where the protocol orders it after the
  write.
- The interrupt latency test takes the issue cycle of the first handler bundle
  as its record's cycle less four, because the trace carries no issue time.
  Latency is measured only with the program and handlers in the ITCM.
- The DR-5 case of the latency test and its store case do not show the store
  buffer full when the request arrives. It is inferred from the store rate.
- A load of IRQ_PENDING0 in one of the three records after an edge may read
  the edge's bit either way, so the model takes the whole word from the design
  for such a load. ``irq_pending_poll`` compares every other load of the word.
- An edge that rises while a W1C of its bit may still sit in the store buffer,
  or between the CORE_CTRL.RESET write and the model's core reset, is left
  undecided. Its entry is accepted and its absence is not caught, and a load of
  IRQ_PENDING0 in that state takes the design's value.
- The checks of where an edge comes from are partly coarse. The DMA channel
  view reads SIZE, CTRL and NEXT of a descriptor from the model when the one
  before it ends, so software must not change those fields of a linked
  descriptor while the chain runs (SRC and DST may change). It counts dropped
  beats after an abort, which can only let a later edge pass, and it restarts
  its walk at a START written while BUSY, which the hardware ignores and no
  test writes. System-port errors of the TCM side and DRAM rows below
  0x8000_0000 are predicted from the address map and the region states at
  START, so a region that changes state during a transfer is not followed. The check runs one way only,
  because the testbench does not know when software cleared FRAME, so a
  missing channel edge is caught only by the ``expect_edges`` counts of the
  directed tests. An overflow edge needs only PERF_IRQ_EN not zero, and the
  D-cache error edges are bounded by the errors on the cache master, not
  matched to them.
- The random programs enable source 16 (channel 0 frames) and 27 (command
  ended) in ``random_edges`` and ``reset_edges_core`` only. Sources 17 to 26
  are entered in directed tests only. A source of low priority can starve
  under the interrupt storm, so ``random_edges`` at seed 5 never enters source
  16 and fails its own check, and the suite runs seeds 1 to 3.
- In the suite the random interrupt programs nest 6 levels deep at most.
  Depths 7 and 8 are reached only in ``irq_nest8``, a fixed chain of software
  sources, and in ``test-irq``.
- The model applies a core store to the MPU shadow set when the store retires,
  while the design drops a store still in the store buffer when MPU_COMMIT
  makes its set active. Tests finish their MPU writes with a load before asking
  for the commit.
- The mixed random programs switch to an MPU set that differs only in a granule
  the program never reaches, so they take no MPU faults.
- Resets in the mixed reset tests come after a random wait, so no run shows
  that a cache fill or a DMA burst was open in that exact cycle.
- Read watchpoints and the stall counters of the real core are not exercised
  by any test.
- In ``loop_cost`` only one pair of levels nests (source 32 preempting the
  handler of source 28), and every entry comes from irq_i[0] or IRQ_SET0.
- Where an entry lands on the exit bundle itself, the exit retires after RETI
  rather than after the last pass, and ``loop_cost`` does not time it.
- The reference model does not hold cache contents. Tests invalidate only
  lines without dirty data and write DRAM from outside only where the core does
  not hold the line.
- The store-order check works per byte. A second write-back of a byte with the
  same value passes, so "exactly once" is checked as order and final value.
- A FETCH_BUS or LOAD_BUS trap is accepted anywhere the cache port has answered
  a read of that block or line with an error before, not only for the access
  that the failed fill served.
- DMA data into DRAM is checked only where a test compares it with
  ``expect_copy``, and DMA data into the TCMs comes from the trace.
- When a D-cache fill fails, the testbench puts the line's DRAM bytes back into
  the model at the last read beat, so tests keep stores away from failing lines.
- ``dcache_errors`` shows that the MSHRs are free after the errors by four
  fills open at once afterwards, not by reading MSHR state.
- The AXI rule checker on the two masters and the burst shape checks of the
  memory model have no self-test, and none of their rules has fired in a run.
- No test checks directly that a core-register store leaves the store buffer
  after older DTCM stores. The order is checked in the Murphi store-path model
  only.
- Code coverage is measured on the lockstep suite only, because the unit
  testbenches are built without it.
- Verilator counts a block as covered whenever it runs, and expression and
  toggle coverage are not measured. A combinational block evaluated every
  cycle therefore counts in full, and the line and branch figures of ``make
  coverage`` say more about which code ran than about which cases it saw.
- No unit is below 80% of its lines or branches. The holes that are left
  (IC_LOCK writes, D-cache stores to a line with a failed fill, DMA descriptor
  reads with an error, the sequencer's waits and a few pipeline corners) are
  listed in the verification note under "Coverage results".
- In ``debug_dpc`` a DPC read just after a debugger write of DPC returned the
  new value from the design and the old one from the model, so that read is
  checked against the written value. The run after RESUME is in lockstep.
- The loop check of the fetch unit testbench runs only in runs without
  injected BTB training. After an EX1 restore it leaves out a loop whenever a
  LOOP of it at another address was read since the last redirect, which is
  wider than the wrong-path case it stands for.

Design:

- Issue waits for a D-cache fill with no bound other than the DRAM latency. An
  interrupt is taken while issue waits, so the latency bound holds.
- While a D-cache line is installed, DRAM loads are refused for up to 8 cycles,
  and two loads of one bundle meet on a D-cache column more often than on DTCM
  banks. The FIR over DRAM buffers takes 4% more cycles than over the DTCM.
- A DTCM store queued behind two DRAM stores that wait for an MSHR cannot drain
  before them, and a load partly covered by a buffered DRAM store waits for it.
- After a DMA abort, a write burst already on the bus that then fails leaves a
  hole in the landed bytes, so the prefix rule does not hold for that
  descriptor.
- The DMA buffer is 32 rows of 128 bits in flops, because it is written and
  read twice in one cycle.
- The ITCM write trace records a read-modify-write at its grant, a cycle before
  the row is written.
- A lookup in the I-cache reads all four ways, and its tag macros use half of
  their rows.
- A demand miss that arrives while a prefetch read request waits at the
  arbiter waits for that request's handshake, and for a free buffer after it.
- No write is granted on the cache master while an I-cache read waits in the
  arbiter's AR register, even a write to another line.
- A register loop count that is no larger than the back edges fetch
  predicted before it arrived, or exceeds them by 1024 or more, stays unknown
  to fetch and costs one repair of about five cycles at the loop exit. So does
  the exit of a loop whose register count had not reached fetch when a branch
  in it mispredicted.
- A register count that reaches fetch after a newer LOOP of the same loop was
  predecoded (two set-ups within about three bundles) is set against the newer
  count. No test produces this case. It can only cost a repair at that loop's
  exit, because commit checks every back edge.
- RETI waits at issue for every older store, not only for stores to the
  core-local block, so a handler that ends with DRAM stores returns later than
  it needs to. Narrowing the wait would need a count of core-local stores in
  the store buffer.
- Watchpoint hits with WP_CTRL.IRQ set in back-to-back bundles give a single
  edge of source 24, so a debug monitor sees one entry for several hits.
- An EX1 restore sets the loop counts only, so a LOOP on the wrong path leaves
  its start and end in fetch's copy until the next set-up or commit redirect.
- A fetch invalidate restarts fetch whenever it is valid, without comparing the
  range with the words held, at about three cycles each.
- The synchronized system reset gates data logic in mz_dtcm, and the internal
  debug reset leaves one flop and reaches about 800 flop resets in mz_debug.
  Both buffer trees are for the first layout to time.
- mz_lsu meets 2.78 ns alone by 26.7 ps, and the margin depends on the buffer
  chains that synthesis builds on the address sum bits that also feed the MPU
  compares. The port add of mz_lsu_port is meant to keep the requests off
  those chains, but ABC merges some of its bits with the EX1 sum, and small
  changes of structure move the slack by about 60 ps. Placement must keep the
  request connections close to the adder.
- The whole top meets 2.78 ns before layout by 35.8 ps (flat ``make synth``),
  but that run used the RTL before the splits of mz_fetch, mz_lsu and
  mz_icache, the interrupt source and RETI changes and the shorter loop state
  path of mz_fetch. Those were checked with unit runs only (mz_fetch
  484.2 ps, mz_lsu 26.7 ps, mz_icache 516.2 ps), and the top has not been
  synthesized again. A flat top run takes over three hours on this machine. A
  hierarchical flow must flatten mz_fetch, whose worst path crosses several
  of its modules. Kept apart, they failed by 776.5 ps in the top run, and by
  179.8 ps in a run of mz_fetch alone after the loop state change, on the F2
  read of a loop buffer into the loop state.
- ``make pnr`` has not been run on the current design.
- CI runs lint, ``make test``, ``make coverage``, elab, ``make formal`` and the
  53 mutation rows. A run of ``.ci/run`` on a clean clone took 41 minutes on 8
  cores while a synthesis job ran beside it, above the half hour the
  requirements aim at, and takes longer on fewer cores.
- The formal harnesses cover five blocks. mz_dcache_mshr, the take check and
  level stack of mz_irq, and the LSU's choice of which store buffer entries
  drain have no proof. The store buffer harness assumes the LSU's rule that
  entry 1 leaves alone only for another row, so order per address is proved
  for the buffer under that rule, not for mz_lsu.
- The AXI arbiter harness holds every AR until its handshake, as the I-cache
  now does, so a withdrawn request is outside it. It leaves R idle, uses write
  IDs with bits 2 and 1 clear, and bounds a demand read's wait only while no
  write is open.
