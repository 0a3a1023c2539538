Known issues
============

Each line names a feature not built yet, a failing test, a missed target or a
known weakness, with its reason. Failing tests stay in the suite and are listed
in ``dv/tests/known_fail.txt`` with the pattern their failure must match, so
they run on every ``make test`` without failing it.

Features not built yet
----------------------

- I-cache: a fetch from DRAM returns a bus error from a stand-in in the top
  level, so it traps with FETCH_BUS instead of fetching.
- MPU: no execute or data permission check, so the MPU causes never occur.
- Interrupt controller: irq_i and the doorbells raise nothing, WFI waits
  forever, RETI returns to its fall-through address, and ILEVEL reads 8.
- Way conversion: REPART ends with NOT_BUILT and region 4 answers DECERR.
- MPU_COMMIT ends with NOT_BUILT.
- Debug unit: the APB port answers every transfer with PSLVERR, and BKPT
  always traps.
- Core-local register blocks at 0x1000 to 0x2FFF (interrupts, MPU) are
  reserved until their units land.
- The DMA channel interrupts (sources 16 to 23) reach no interrupt controller
  yet, so software polls STATUS.
- The D-cache bus error interrupt (``bus_err_irq_o``, source 26) is tied to
  nothing until the interrupt controller lands, so software polls DC_ERR.
- D-cache: data accesses to DRAM trap with LOAD_UNMAPPED or STORE_UNMAPPED,
  where the reference model performs them. The two store buffer entries kept for
  TCM and register stores have no use until DRAM stores exist, and are not
  implemented.
- MPU: no execute or data permission check, so the MPU causes never occur.
- Interrupt sources of units not built yet: the DMA channels (16 to 23), the
  debug unit (24), the performance counters (25), the D-cache bus error (26)
  and the command sequencer (27) are tied low in mz_dsp. Software can still
  raise them through IRQ_SET0.
- DMA: OVL_LOAD and DMA_ABORT end with NOT_BUILT, and OVL_COMMIT never waits
  for a transfer.
- MPU_COMMIT ends with NOT_BUILT.
- Debug unit: the APB port answers every transfer with PSLVERR, and BKPT
  always traps.
- Core-local register blocks at 0x1000 and above (interrupts, MPU, the
  D-cache half of cache control, DMA) are reserved until their units land.
- The OVL_COMMIT invalidate of an overlay's DRAM source is built but never
  runs, because no OVL_LOAD is accepted without the DMA. REPART does not
  refuse with BUSY for a transfer into region 4 for the same reason.
- Core-local register blocks at 0x2000 and above (MPU, cache control, DMA) are
  reserved until their units land.
- Interrupt controller: irq_i and the doorbells raise nothing, WFI waits
  forever, RETI returns to its fall-through address, and ILEVEL reads 8.
- DMA: OVL_LOAD and DMA_ABORT end with NOT_BUILT, and OVL_COMMIT never waits
  for a transfer.
- Way conversion: REPART ends with NOT_BUILT and region 4 answers DECERR.
- Debug unit: no interrupt controller exists yet to mask interrupts while the
  core is halted or stepping, and the performance counter overflow interrupt
  and the cache miss counters have nothing connected.
- Core-local register blocks at 0x1000, 0x3000 and 0x4000 (interrupts, cache
  control, DMA) are reserved until their units land.

Failing tests
-------------

- ``dma_overlay``: in the tree these tests ran on, OVL_COMMIT does not yet
  invalidate the I-cache lines of the DRAM range that the region's OVL_LOAD
  read, so code run from that range before the commit still runs in its old
  version afterwards. The region itself runs the new image.
- ``icache_repart`` and ``dma_abort_commit``: in the same tree REPART ends with
  NOT_BUILT. The abort and commit cases of ``dma_abort_commit`` pass before
  it. All three tests are meant to pass once REPART and the commit invalidate
  are joined with the DMA's overlay commands in the command sequencer.
  ``icache_repart`` passed once on the I-cache RTL that has REPART, without the
  D-cache and the DMA, with this testbench.

Missed or unmeasured targets
----------------------------

- Interrupt latency cannot be measured until the interrupt controller exists.
- Interrupt latency has no make target yet. The stage count of the interrupt
  controller note gives the first handler bundle at cycle 7 after irq_i rises
  and at cycle 9 after the host accepts a doorbell write.
- Interrupt latency is measured by ``make test TEST=irq_latency`` only while
  the core runs from ITCM. The case of a stream of DRAM store misses waits for
  the D-cache.
- The slowdown of a playback loop during a 32 KB overlay load cannot be measured
  until the DMA exists.

Weaknesses
----------

- The testbench turns the design's assertions on four cycles after the system
  reset falls, because two of them (an operand range check in mz_xshift and a
  ready check in mz_host) fire on the random state before the reset reaches the
  synchronizers.
- RETI with no running level is a no-op rather than a trap, so a stray RETI
  goes unnoticed.
- A handler that clears its source with a store must load a core-local
  register before RETI, or the source is taken again. The hardware does not
  order the store against RETI.
- AP writes to host registers reach the model when the slave accepts the
  beat, while the design performs them a cycle or two later. A core read of an
  A2D register is therefore compared only where the protocol orders it after
  the write, such as a message word read by the handler of its doorbell. The
  random handlers read neither A2D_PENDING nor IRQ_PENDING1.
- The checker accepts an entry that was legal before core stores into the
  interrupt block drained, until a core-local load or for 32 cycles, and an
  entry of a line that fell in the last three cycles. A wrong entry inside those
  windows is not caught.
- The interrupt latency test takes the issue cycle of the first handler bundle
  as its record's cycle less four, because the trace carries no issue time. A
  handler whose first bundle stalls after issue would read as slower, never as
  faster.
- The store case of the latency test runs two stores per bundle into one bank
  with host traffic on the same banks, but no probe shows that the store buffer
  was full when the request arrived.
- Random interrupt programs nest to a depth of 5 at most (seeds 1 to 9), so
  the deepest three levels of the stack are not reached.
- The model applies a core store to the MPU shadow set when the store retires,
  while the design drops a store still in the store buffer when MPU_COMMIT
  makes its set active. Tests finish their MPU writes with a load before asking
  for the commit. The point of a set switch and of a debugger halt is taken
  from the trace.
- Interrupts have not run together with MPU set switches or debug halts. The
  interrupt work and the MPU and debug work conflict in the core pipeline, so
  the interrupt tests ran on a tree with the interrupt controller only and the
  MPU and debug tests on one with the MPU and debug unit only. ``mpu_faults``,
  ``mpu_random``, ``debug_session``, ``debug_wfi`` and ``debug_reset_halted``
  fail on a tree without the MPU and debug unit.
- No test checks directly that a core-register store leaves the store buffer
  after older DTCM stores. The order follows from the buffer's structure and is
  checked in the Murphi store-path model only.
- While a D-cache line is installed, DRAM loads are refused for up to 8
  cycles.
- A DTCM store queued behind two DRAM stores that wait for an MSHR cannot
  drain before them, and a load partly covered by a buffered DRAM store waits
  for that store, which may wait for DRAM. The two kept entries let a
  handler's TCM stores commit, but they do not bound its drain time.
- Issue waits for a fill with no bound other than the DRAM latency. The
  interrupt controller must take an interrupt while issue waits, because no
  bundle reaches commit then.
- The reference model has no D-cache registers, so ``dram_smoke`` uses none,
  and a test that polls DC_STATUS cannot run in lockstep yet.
- mz_dcache has not been synthesized.
- The synchronized system reset also gates data logic in mz_dtcm (the grants
  that keep ports closed during reset), so its buffer tree is on data paths
  that the first top-level layout must time.
- The synthesis results were measured before the trace port was registered,
  and ``make pnr`` has not been run on any unit other than an early mz_fetch.
- CI runs the whole mutation table with its tests. A run of ``.ci/run`` on a
  clean clone took 13 minutes on 8 cores, about half of it for the mutants,
  against an aim of ten minutes, and takes longer on fewer cores.
- A register count of 1024 or more, or one no larger than the back edges
  fetch predicted before the LOOP committed (up to about four for a one-bundle
  body), stays unknown to fetch and costs one repair of about five cycles at
  the loop exit.
- The loop counts carried with a bundle are taken when it leaves the aligner.
  A branch that left before the register count of its loop reached fetch
  carries the count as unknown, so if it mispredicts in EX1, the exit of that
  loop pays one repair.
- An EX1 restore sets the loop counts only. A LOOP on the wrong path behind a
  mispredicted branch leaves its start and end in fetch's copy until the next
  set-up or commit redirect, which costs wrong predictions only.
- The aligner copy of the loop counts does not clear a loop that fetch has
  left. After an EX1 restore or a region restart, fetch holds such a loop as
  running with a count of one, which predicts no back edge.
- A fetch invalidate restarts fetch whenever it is valid, without comparing
  the range with the words held, at about three cycles each.
- A loop buffer group that crosses into the next block has its second part
  looked up in the BTB, except where the first block lies in the last BTB set
  (address bits 8:4 all ones). A taken branch in that part then mispredicts
  on every pass.
- The fetch unit testbench drives neither the loop state of a redirect nor
  register counts. Those paths run only in the top-level tests (loop_cost,
  isa_loop, loop_restore, random), where the lockstep model checks results.
- No test runs an interrupted loop, because there is no interrupt controller
  yet. Its return is a commit redirect and restores the committed loop state.
- Fetch forgets its loop counts after any redirect, so a loop with a register
  count, or one in which a branch mispredicted, pays one repair of about five
  cycles at its exit. The loop copy carried with a branch bundle is not built.
- After an MTC to a loop register, fetch keeps its old copy of the loop until
  the next LOOP set-up, and commit repairs every wrong guess.
- Words served from a loop buffer get no BTB lookup, so a taken branch inside
  a body of 8 words or less mispredicts on every pass. Bodies longer than 8
  words do not use the buffer.
- Fetch has no I-cache invalidate input yet, so the loop buffers are cleared
  by the commit-stage redirect of ISYNC and by region flushes. An MPU set
  switch is a commit-stage redirect as well, and loop buffer words are checked
  on their F1 address against the set active then, so a buffer never serves
  words passed by an older set.
- The reference model has no MPU and no debug unit yet. The lockstep suite
  therefore runs only with region 0 open, which is the reset state, and with
  halts, steps and resumes that change no architectural state
  (``debug_halt``). A committed BKPT with BKPT_EN set and debugger register
  writes are not followed by the model.
- mz_lsu synthesized alone meets its port budgets by 27 ps at the slow corner
  (``make synth UNIT=mz_lsu``). The worst paths run from the EX1 address
  generator select to the D-cache and DTCM request addresses, and each passes
  a chain of six to eight buffers on a sum bit that also drives the 32 MPU
  compares of its slot. Placement must build a buffer tree that keeps the
  request taps near the adder.
- The top has not been synthesized with the MPU, the debug unit and the DMA.
  A ``make synth`` run of the top was still in its ABC mapping step after 48
  minutes, so the worst top-level paths, the cell count and the macro count of
  the current design are not known.
- The internal debug reset leaves one flop and reaches 798 flop resets in
  mz_debug. Its buffer tree and its recovery and removal timing are for the
  first layout to check.
- Read watchpoints, BKPT_EN and the stall counters of the real core are not
  exercised by any test. The debug reset with a TCM access in flight is
  tested in ``make test-debug`` against a stand-in of the system port only.
- mz_fetch synthesized alone meets 2.78 ns by 34 ps at the slow corner
  (``make synth UNIT=mz_fetch``), and mz_fetch.sv is longer than the 600 lines
  of logic the house style allows for one file.
- The interrupt controller is not in the tree the memory tests run on, so the
  R-1 case (a load miss, a write to its line by another master and an
  interrupt that squashes the load, with a handler that invalidates the line
  and reads it again) is not written. The D-cache bus-error interrupt is not
  connected, and the tests poll DC_ERR instead.
- The reference model does not hold cache contents. Tests invalidate only
  lines without dirty data and write DRAM from outside only where the core
  does not hold the line, because the model cannot tell which dirty bytes an
  INVALIDATE drops or which stale line the core still reads.
- The store-order check works per byte. It finds a write-back of stale data
  after newer data and a value never stored, but a second write-back of a byte
  with the same value passes, so "exactly once" is checked only as order and
  final value.
- A FETCH_BUS or LOAD_BUS trap is accepted anywhere the cache port has
  answered a read of that block or line with an error at any time before, not
  only for the fetch or load that the failed fill served. The tests check the
  number of traps in the DTCM.
- DMA writes into DRAM reach the model as they are written, so DMA data into
  DRAM is checked only where a test compares it with ``expect_copy``. The same
  holds for DMA data into the TCMs, which comes from the trace.
- When a D-cache fill fails, the testbench puts the line's DRAM bytes back into
  the model at the last read beat. A store to that line that retires between
  that beat and the MSHR's release would be dropped in the model and kept in
  the design, so the tests keep stores away from failing lines.
- ``dcache_errors`` shows that the MSHRs are free after the errors only by
  four fills open at once afterwards, not by reading MSHR state.
- ``random_dram`` programs store only about 50 DRAM bytes each.
- The AXI rule checker on the two masters (``mz_axi_check``) and the burst
  shape checks of the memory model have no self-test, and none of their rules
  has fired in a run.
- The DMA buffer is 32 rows of 128 bits in flops (4,096 of the 7,767 flops of
  mz_dma in ``make synth UNIT=mz_dma``), because it is written and read twice
  in one cycle. The top-level synthesis has not been run with the DMA in it.
- The DMA channel registers are core-only. The AP learns the end of an overlay
  transfer from OVL_COMMIT and cannot read BYTES after a DMA_ABORT.
- After a DMA abort, a write burst already on the bus that then fails leaves a
  hole in the landed bytes, so the prefix rule of the DMA note does not hold
  for that descriptor.
- The ITCM write trace records a read-modify-write at its grant, a cycle before
  the row is written. No fetch can read a region that takes writes, so only
  the order against later writes matters.
- mz_host_seq takes a DMA_ABORT during the OVL_COMMIT wait one cycle after the
  CMD write, from the ARG0 of that cycle, as the sequencer does for every
  command.
- The reference model does not know the I-cache registers, so a program that
  writes them mismatches in lockstep. The range invalidate and way locking are
  tested in ``test-icache`` only.
- OVL_COMMIT requests no commit-stage refetch after it invalidates an
  overlay's DRAM source, so bundles that decode took from the old lines may
  still retire.
- A lookup in the I-cache reads all four ways, and its tag macros use half of
  their rows.
