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
- DMA: OVL_LOAD and DMA_ABORT end with NOT_BUILT, and OVL_COMMIT never waits
  for a transfer.
- Way conversion: REPART ends with NOT_BUILT and region 4 answers DECERR.
- MPU_COMMIT ends with NOT_BUILT.
- Debug unit: the APB port answers every transfer with PSLVERR, and BKPT
  always traps.
- Core-local register blocks at 0x1000 and above (interrupts, MPU, DMA) are
  reserved until their units land. In the cache control block only the
  D-cache half answers, and the I-cache offsets read as reserved.
- The D-cache bus error interrupt (``bus_err_irq_o``, source 26) is tied to
  nothing until the interrupt controller lands, and its master is connected
  straight to the cache port until the arbiter shared with the I-cache lands.

Failing tests
-------------

- ``bank_conflict``: a host read behind a queued host write takes 14 cycles
  against the test's budget of 12. The specification's bound of 4 waiting
  cycles per system request holds in the TCM unit test, and it is not settled
  whether the test or the host's in-order system-port queue changes.

Missed or unmeasured targets
----------------------------

- Interrupt latency cannot be measured until the interrupt controller exists.
- The slowdown of a playback loop during a 32 KB overlay load cannot be measured
  until the DMA exists.

Weaknesses
----------

- The testbench turns the design's assertions on four cycles after the system
  reset falls, because two of them (an operand range check in mz_xshift and a
  ready check in mz_host) fire on the random state before the reset reaches the
  synchronizers.
- The reference model has no hook for host-side writes into the mailbox
  registers, so a core read of A2D_PENDING or A2D_MSG is not compared in
  lockstep.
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
- The synchronized system reset also gates data logic in mz_dtcm (the grants
  that keep ports closed during reset), so its buffer tree is on data paths
  that the first top-level layout must time.
- The synthesis results were measured before the trace port was registered,
  and ``make pnr`` has not been run on any unit other than an early mz_fetch.
- CI runs the whole mutation table with its tests. A run of ``.ci/run`` on a
  clean clone took 13 minutes on 8 cores, about half of it for the mutants,
  against an aim of ten minutes, and takes longer on fewer cores.
- Fetch forgets its loop counts after any redirect, so a loop with a register
  count, or one in which a branch mispredicted, pays one repair of about five
  cycles at its exit. The loop copy carried with a branch bundle is not built.
- After an MTC to a loop register, fetch keeps its old copy of the loop until
  the next LOOP set-up, and commit repairs every wrong guess.
- Words served from a loop buffer get no BTB lookup, so a taken branch inside
  a body of 8 words or less mispredicts on every pass. Bodies longer than 8
  words do not use the buffer.
- Fetch has no I-cache invalidate or MPU switch input yet, so the loop buffers
  are cleared by the commit-stage redirect of ISYNC and by region flushes.
- mz_fetch synthesized alone meets 2.78 ns by 34 ps at the slow corner
  (``make synth UNIT=mz_fetch``), and mz_fetch.sv is longer than the 600 lines
  of logic the house style allows for one file.
