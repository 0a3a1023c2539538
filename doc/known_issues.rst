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
