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
- Way conversion: REPART ends with NOT_BUILT and region 4 answers DECERR.
- MPU_COMMIT ends with NOT_BUILT.
- Debug unit: the APB port answers every transfer with PSLVERR, and BKPT
  always traps.
- Core-local register blocks at 0x2000 and above (MPU, cache control, DMA) are
  reserved until their units land.

Failing tests
-------------

- ``bank_conflict``: a host read behind a queued host write takes 14 cycles
  against the test's budget of 12. The specification's bound of 4 waiting
  cycles per system request holds in the TCM unit test, and it is not settled
  whether the test or the host's in-order system-port queue changes.

Missed or unmeasured targets
----------------------------

- Interrupt latency has no make target yet. The stage count of the interrupt
  controller note gives the first handler bundle at cycle 7 after irq_i rises
  and at cycle 9 after the host accepts a doorbell write.
- The slowdown of a playback loop during a 32 KB overlay load cannot be measured
  until the DMA exists.

Weaknesses
----------

- The testbench turns the design's assertions on four cycles after the system
  reset falls, because two of them (an operand range check in mz_xshift and a
  ready check in mz_host) fire on the random state before the reset reaches the
  synchronizers.
- The lockstep checker does not follow interrupt entries, so no test of the
  suite takes an interrupt. mz_irq is checked in its unit test only.
- RETI with no running level is a no-op rather than a trap, so a stray RETI
  goes unnoticed.
- A handler that clears its source with a store must load a core-local
  register before RETI, or the source is taken again. The hardware does not
  order the store against RETI.
- The reference model has no hook for host-side writes into the mailbox
  registers, so a core read of A2D_PENDING or A2D_MSG is not compared in
  lockstep.
- No test checks directly that a core-register store leaves the store buffer
  after older DTCM stores. The order follows from the buffer's structure and is
  checked in the Murphi store-path model only.
- mz_lsu synthesized alone misses by 33 ps under the unit's port budget on the
  path from the EX1 address generator to the DTCM request, because the store
  buffer's drain choice waits for the load address. In the top the same path
  meets with 852 ps (``make synth``).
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
