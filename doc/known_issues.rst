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
- Interrupt controller: irq_i and the doorbells raise nothing, WFI waits
  forever, RETI returns to its fall-through address, and ILEVEL reads 8.
- DMA: OVL_LOAD and DMA_ABORT end with NOT_BUILT, and OVL_COMMIT never waits
  for a transfer.
- Way conversion: REPART ends with NOT_BUILT and region 4 answers DECERR.
- MPU_COMMIT ends with NOT_BUILT.
- Debug unit: the APB port answers every transfer with PSLVERR, and BKPT
  always traps.
- Core-local register blocks at 0x1000 and above (interrupts, MPU, cache
  control, DMA) are reserved until their units land.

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
- mz_fetch synthesized alone misses 2.78 ns by 258 ps at the slow corner
  (``make synth UNIT=mz_fetch``), on paths from ``itcm_rsp_i`` through the F2
  checks into the return stack and the loop counts, and by 54 ps from register
  to register. Before the loop state restore and the second BTB read it met
  by 34 ps. The paths into the F1 address register still meet, by 55 ps
  against 162 ps before. The paths have not been reworked yet.
