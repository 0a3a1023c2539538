Model checking of the memory protocols
======================================

The store path and the fetch side both hold state that several requesters
read and write out of order. We check them with two Murphi models in
``dv/murphi``, written ahead of the RTL and run by the rumur model checker.
Each model is cut to the smallest size at which requests still collide (two
addresses in one line or one bank, two slots, one fill in flight). Each state
that the checker reaches is tested against the properties below, and a
deadlock or a state from which the system can no longer drain is an error as
well.

``store_path.m`` works at the level of messages. Each AXI channel, the store
buffer, the MSHRs, the write-back buffer, the maintenance walk and the DTCM
bank arbiter moves one step at a time, in any interleaving. A message that
arrives in a state that does not expect it is an error.

``fetch_inval.m`` works cycle by cycle. One rule advances F1, F2, the queue,
the aligner, the fill slots, the command sequencer and the invalidate walk
together. The action of the core in the cycle and the AXI beat that arrives
are chosen freely. Host commands, host writes, DMA beats and code writes to DRAM
happen between cycles. It contains only the stalls and bypasses that the
architecture states, plus the rules listed under `Specification rules`_.

Running the models
------------------

``make model`` translates each model with rumur, compiles the verifier with
``cc -O2 -mcx16`` and runs it from the repository root into
``$(BUILD)/murphi`` (``build/murphi`` by default). The target fails when rumur
is missing, when a verifier reports an error and when a run does not finish
within 600 s. It is not part of CI. The rumur package is installed with
``apt-get install rumur``.

Rumur has no command-line switch for undefining idle fields. The models
undefine each entry where it is freed, to give a free entry one
representation. Because the verifier stops on a read of an undefined field, a
model that uses a stale field also fails.

We measured the following with ``make model`` on the 8-thread build host,
which took 2 min 2 s in all. Other runs of the store path verifier on the same
host took between 83 s and 178 s, and the run time barely depends on the
thread count.

.. list-table::
   :header-rows: 1

   * - Model
     - Start scenarios
     - States
     - Rules fired
     - Time
   * - store_path
     - DRAM, bank
     - 2,126,348
     - 14,395,207
     - 83 s
   * - fetch_inval
     - fill, region
     - 391,502
     - 8,074,257
     - 21 s

Store path model
----------------

Contents
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Design
     - Model
   * - store buffer
     - 8 entries, 2 kept for TCM and register stores
     - 3 entries, 1 kept
   * - D-cache
     - 16 KB, 2 ways, 128 sets
     - 1 set of 1 way. Lines LA (words A0, A1) and LB (word B0) both map to it
   * - MSHRs
     - 4, each its own AXI ID
     - 2, symmetric
   * - write-back buffer
     - as designed
     - 1 line, held until its B response
   * - AXI
     - AR, R, AW, W, B, out of order across IDs
     - AR as a step of the MSHR, one R message per MSHR, one W and one B
       message, any order across IDs
   * - DTCM
     - 8 banks of 64 bits
     - one row holding T0 (core byte) and T1 (system-port byte)
   * - system port
     - host, DMA and debug, 4-cycle starvation bound
     - one narrow writer to T1, bound of 4 bank cycles
   * - core-local registers
     - register block
     - one register RG
   * - maintenance
     - clean, invalidate, clean and invalidate by range
     - clean of LA, clean and invalidate of LB, clean of all for the reset
   * - DMA
     - 8 channels
     - one write to B0 in DRAM

A committed store enters the buffer in program order and carries a sequence
number per address as its data. DRAM stores hit the cache line or move into an
MSHR. A fill can return an error. Loads forward from the buffer, hit the cache
or miss, and a missed load squashes its bundle and replays. An interrupt can
abandon the waiting load at any time. The host can request a core reset at any
time.

To stay inside the time limit the model starts in one of two scenarios, which
share all rules:

* The DRAM scenario has two stores to A0, one to A1 and one DMA write to B0,
  with all loads, maintenance and the core reset.
* The bank scenario has two stores to T0, one to RG, one system-port write to
  T1 and one store to A0, with the same loads, maintenance and core reset.

Checks
~~~~~~

* Each store to T0 and RG is written exactly once and in order (the value
  written is always the previous one plus one).
* DRAM does not go backwards (no write-back carries a value older than DRAM),
  and a core reset finds all committed stores to A0 and A1 in DRAM.
* The newest copy of A0 and A1 in the hierarchy (buffer, MSHR store data,
  cache, write-back buffer, DRAM, in that order) always equals the last
  committed store.
* Each load returns the last committed store. A load of B0 after an invalidate
  of LB that was issued after the DMA write returns the DMA data.
* A clean of LA completes only when all older stores to LA are in DRAM.
* Neither read-modify-write in the DTCM row overwrites the byte of the other
  writer, and the system request waits at most 4 bank cycles.
* A register write does not pass an older TCM store.
* DRAM stores stay out of the kept entries.
* An MSHR holding a failed fill exists only while its load waits to replay,
  and no two MSHRs hold the same line.
* From each reachable state the store buffer, the MSHRs, the write-back buffer,
  the walk and the bank can drain (liveness), and no state is without a
  successor.

A store whose data a failed fill dropped, and which the bus-error interrupt
reported, is exempt from the DRAM checks (store path rule 7).

Left out
~~~~~~~~

* Partial overlap between loads and stores, byte masks, and forwarding of mixed
  sizes. Each access is one word.
* Two stores per cycle, the second DTCM bank of a 128-bit system access, and
  bank conflicts between the two core slots. A core load to the row is
  represented only as contention in the bank cycle.
* Write-back errors. B always returns OKAY, and the imprecise interrupt is
  raised only for failed fills that held store data.
* MPU faults, the slot and size of a trap, and the load-miss latency budget.
* More than one set. Set-by-set walking and its ordering with fills to
  other sets are not covered.

Fetch model
-----------

Contents
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Design
     - Model
   * - fetch block
     - 16 bytes
     - one block per address (D1, D2, D3, R0, R4)
   * - DRAM code
     - any
     - line L0 (D1 is its last block) and line L1 (D2, D3). A bundle in D1
       straddles into D2
   * - I-cache
     - 32 KB, 4 ways, 4-beat lines
     - 1 set, way 0 and way 1 (way 1 stands for way 3), 2-beat lines
   * - fills
     - demand and prefetch, own IDs, critical beat first
     - the same, each beat OKAY or SLVERR
   * - queue
     - 8 words plus the F2 block register
     - 2 blocks plus the F2 register
   * - loop buffers
     - LOOP0 and LOOP1, 8 words each
     - LOOP0, one block
   * - ITCM
     - regions 0 to 3 and region 4
     - region 0 (R0) and region 4 (R4, in way 1)
   * - overlay transfer
     - any length
     - two beats, each OKAY or failing (error or DMA_ABORT)

F1 reads the ITCM region or looks up the cache. F2 checks the region state in
the next cycle, or waits for a missed block, starting the demand fill and the
prefetch of the next line. A block leaves F2 for the queue when there is room.
The aligner retires the head block, or D1 and D2 together. A trap-marked
block flushes the front end. Versions stand for contents. Each DRAM line and
each region carries a version that a code write, host write, overlay transfer
or REPART raises, and each block in flight carries the version it was read
with.

The model starts in one of two scenarios:

* In the fill scenario region 0 is LIVE after boot. Fetch runs from DRAM and
  region 0 through fills, one code write to L1, range invalidates of L1, loop
  set-up at D2, loop-state writes to R0 and one REPART. Redirects go to D1
  (the straddle, with L0 missed at its second beat and L1 prefetched) and to
  D3 (a demand miss into L1 at its second beat).
* In the region scenario everything starts from reset with both regions
  LOADING. Fetch runs from R0 and R4 through host writes, OVL_LOAD,
  OVL_COMMIT, DMA beats that may fail, REPART in both directions and
  loop-state writes to R0.

Checks
~~~~~~

* A retired block of a DRAM line is never older than the version current when
  the last completed invalidate of that line was issued.
* A retired ITCM block does not come from a partly written overlay, nor from an
  image older than the one that the last OVL_COMMIT of the region made LIVE.
* The loop buffer only feeds code from the current loop start.
* The region holding the last retired bundle stays LIVE (Design review, DR-3,
  and the refusal in OVL_LOAD).
* No fill installs into a converted way, and no lookup hits a converted way.
* The demand fill and the prefetch do not hold the same line at once.
* From each reachable state the sequencer, the invalidate, the transfer and both
  fills can become idle with F2 not waiting (liveness), and no state is without
  a successor.

Left out
~~~~~~~~

* The BTB, the return stack, LOOP1 and the loop count. The back edge is taken
  whenever the core chooses.
* Beats of one burst reading different versions. Memory is read once per burst.
* Tag compare and data read in different cycles for the I-cache.
* MPU execute checks and MPU_COMMIT.
* Boot host writes are trusted. The model does not judge whether a host wrote
  a whole image before OVL_COMMIT.
* The core reset, the debug reset and the imprecise interrupt of a failed
  prefetch. A failed prefetch is checked only for not being forwarded or
  installed.
* In the fill scenario region 4 does not become LIVE, and the region scenario
  has no DRAM fetch. Fills aimed at a converting way are therefore checked
  only with one REPART.

Specification rules
-------------------

The models rely on the rules below. Most of them are also stated for the
design in the interface specification, the mailbox protocol, the note Rules
beyond the architecture or a unit note, as the table after the two lists
shows, though not always in the same detail. The lists keep the form in which
the models use them.

Store path
~~~~~~~~~~

#. A DRAM store commits only when the store buffer holds fewer DRAM stores
   than its size minus the kept entries. TCM and register stores may use any
   free entry.
#. A DRAM store at the head of the buffer that misses with no free MSHR stays
   in the buffer. Stores to other addresses keep draining past it.
#. There is at most one MSHR per line. A store to a line with an MSHR merges
   into that MSHR, also after the fill data has returned and before the line
   is installed. A load miss to such a line waits on the same MSHR.
#. A store to a line whose MSHR holds a failed fill for a waiting load stays
   in the buffer until that load has replayed or been abandoned.
#. The victim is chosen when the fill installs. A dirty victim moves to the
   write-back buffer, and the install waits while that buffer is occupied.
#. The AR of a fill is not issued while the write-back buffer holds the same
   line, from the eviction until its B response.
#. A fill that returns an error while it holds store data raises the imprecise
   bus-error interrupt with the line address, drops the store data and frees
   the MSHR unless a load waits on it. A store dropped this way is no longer
   owed to DRAM, so a clean or the core reset does not wait for it.
#. An MSHR whose fill failed and whose load waits is freed when the load
   replays and traps, or when the bundle is abandoned (interrupt, core reset).
#. A cache maintenance operation starts only when no older DRAM store is in
   the buffer. From its start to its end, a miss to a line in its range
   allocates no MSHR (loads and stores wait) while hits proceed. The walk
   starts only when each MSHR whose line is in the range has installed its
   line or failed. A clean completes when the write-back of the last dirty
   line in its range has had its B response.
#. The core-reset sequence abandons a waiting load, waits for a running
   maintenance operation, drains the buffer, runs a clean of the whole cache
   under rule 9, waits until no MSHR is busy, the write-back buffer is empty
   and no AXI transaction is outstanding, and only then asserts the reset.
#. A narrow write to a DTCM row locks the row from its read to its write-back.
   The locked write-back wins the next cycle against all requesters. A core
   read-modify-write does not start once the waiting system request has lost
   3 cycles, so the system request still wins within 4.
#. A register store leaves the buffer only after all older TCM stores have
   been written. A register load waits for all older TCM and register stores
   and is not forwarded.

Fetch side
~~~~~~~~~~

#. The region state is checked in F2, in the cycle the block arrives from the
   F1 read. A block from a region that is not LIVE, or from region 4 while it
   does not exist, is marked to trap.
#. OVL_LOAD is refused when the last retired bundle lies in the region, and
   also while any overlay transfer is open (busy resource). On acceptance it
   drops the queue, F2 and loop-buffer entries of the region in the same cycle
   as it sets LOADING.
#. A transfer that fails or is aborted marks its region. OVL_COMMIT on a marked
   region fails, and only a new OVL_LOAD clears the mark. Host writes do not.
#. OVL_COMMIT on a LIVE region is refused (wrong state). Otherwise it waits for
   an open transfer, seals in one cycle and, in the next, drops the queue, F2
   and loop-buffer entries of the region and sets LIVE.
#. REPART checks its refusal conditions when it is accepted. It then stops
   allocation into the way (hits continue), waits for the demand fill and the
   prefetch aimed at it, invalidates the way and the loop buffer, and sets
   region 4 LOADING. The reverse REPART drops the queue, F2 and loop-buffer
   entries of region 4 in the cycle the way returns to the cache.
#. A range invalidate poisons fills to covered lines when it starts. While it
   runs, a fetch from the range neither hits nor starts a fill. A poisoned fill
   is neither forwarded nor installed, and frees its slot after its last beat.
   When the invalidate completes, the queue, the F2 register and the loop
   buffer are flushed and fetch restarts from the next bundle, as after
   MPU_COMMIT.
#. The valid bit of the loop buffer is cleared by loop set-up, by a loop-state
   write, by each I-cache invalidate and by each region-state change made by
   OVL_LOAD, OVL_COMMIT or REPART. A back edge with the bit clear refetches
   from the loop start, and the buffer refills as the start block retires.
#. A demand beat with an error is forwarded marked to trap, and the line is
   not installed. A fetch waiting on a prefetch beat that fails is not
   forwarded and misses again once the prefetch slot is free.

The design states the rules in these places:

==============  ==========================================================
Rule            Stated in
==============  ==========================================================
store path 1    D-cache note (Stores), memory note (Store buffer)
store path 2    D-cache note (Stores)
store path 3    interface specification (Where requests meet)
store path 5    D-cache note (MSHRs), which chooses the victim way at
                allocation
store path 6    interface specification (Cache master, Where requests meet)
store path 7    Rules beyond the architecture (D-cache), interface
                specification (D-cache registers)
store path 8    Rules beyond the architecture (D-cache)
store path 9    Rules beyond the architecture (D-cache), interface
                specification (Where requests meet)
store path 10   interface specification (Core control)
store path 11   interface specification (Where requests meet), memory note
                (DTCM arbitration)
store path 12   memory note (Core-local registers)
fetch side 1    interface specification (Address map, Where requests meet)
fetch side 2    mailbox protocol (OVL_LOAD)
fetch side 3    mailbox protocol (OVL_LOAD), where the failed OVL_COMMIT
                also clears the mark
fetch side 4    mailbox protocol (OVL_COMMIT)
fetch side 5    mailbox protocol (REPART), interface specification (Where
                requests meet)
fetch side 6    interface specification (Cache control registers, Where
                requests meet), Rules beyond the architecture (Fetch side)
fetch side 7    Rules beyond the architecture (Fetch side)
fetch side 8    instruction set specification (Traps, FETCH_BUS)
==============  ==========================================================

Store path rule 4 is not stated outside this note.

Counterexamples found
---------------------

The fixes listed in the design review and the starvation rule were in the
models from their first run. The traces below came up while the models
were developed, and each led to the rule named.

.. list-table::
   :header-rows: 1

   * - Model
     - Trace
     - Rule
   * - store_path
     - A store to A0 moves into an MSHR, a clean of LA is issued and a younger
       store to A0 commits. The fill returns SLVERR and drops the older store,
       and the clean completes with DRAM still older than the store it was
       issued after.
     - store path 7 (a dropped store is reported and no longer owed)
   * - fetch_inval
     - Region 0 is LIVE and R0 is fetched into F2. OVL_LOAD region=0 is
       accepted because the committed PC is elsewhere, and the R0 block then
       retires with region 0 LOADING.
     - fetch side 2 (OVL_LOAD drops the region's entries)
   * - fetch_inval
     - OVL_LOAD region=4 opens a transfer that writes one beat. OVL_LOAD
       region=0 is accepted and takes over the overlay channel. OVL_COMMIT
       region=4 finds no transfer open, seals half an image and fetch
       returns it.
     - fetch side 2 (one overlay transfer at a time)

Deliberate test bugs
--------------------

Each property was shown to fail by a change of one statement to a copy of the
model built outside the repository. A few copies change a second statement,
either the same fix in its second place or a rule or invariant disabled so
that the intended check is the one that fires. None of these copies is kept.
Each run below stopped with the error shown within 4 s, except the
failed-prefetch one, which needs the whole liveness pass (37 s).

A starved system request that wins between the core's read and write-back
cannot happen under store path rule 11. That copy explored the same 2,126,348
states as the model and reported no error. The bug for a host byte and a core
byte in one word was therefore made by letting any pending system read pass
the locked write-back.

The bugs also found a gap in the fetch model itself. Its loop first started at
D1 in line L0, which no invalidate covers, so a range invalidate that kept the
loop buffer valid went unreported. The loop now starts at D2 in line L1, and
that bug is reported as listed.

.. list-table::
   :header-rows: 1

   * - Model
     - Change
     - Reported
   * - store_path
     - the walk does not wait for covered MSHRs
     - clean finished before an older store reached DRAM
   * - store_path
     - as above, with no core clean issued
     - core reset lost a committed store
   * - store_path
     - as above, with no clean and no core reset
     - load of B0 returned data older than the invalidate
   * - store_path
     - a failed fill with store data is kept for a replay
     - failed fill held only for a waiting load
   * - store_path
     - an abandoned load does not free its failed fill
     - failed fill held only for a waiting load
   * - store_path
     - a pending system read goes ahead of the core's locked write-back,
       with the one-lock invariant removed
     - system read-modify-write overwrote a core store
   * - store_path
     - a core read-modify-write starts regardless of the system request's
       wait
     - system port starvation bound
   * - store_path
     - a fill's AR does not wait for the write-back's B response
     - latest committed store is visible
   * - store_path
     - walk-held lines also hold the AR of a covered MSHR
     - deadlock (no rule enabled)
   * - store_path
     - a register store leaves before an older TCM store
     - register write passed an older TCM store
   * - store_path
     - DRAM stores drain regardless of an older store to the same address
     - latest committed store is visible
   * - store_path
     - DRAM stores may take the kept entries
     - DRAM stores stay out of the kept entries
   * - store_path
     - a TCM store stays in the buffer after its write
     - TCM store skipped or repeated
   * - fetch_inval
     - an invalidate does not poison the fill in flight
     - fetch returned bytes from a line an invalidate covered
   * - fetch_inval
     - a poisoned fill still forwards its critical beat
     - fetch returned bytes from a line an invalidate covered
   * - fetch_inval
     - a loop-state write keeps the loop buffer valid
     - loop buffer fed another loop's code
   * - fetch_inval
     - OVL_LOAD and OVL_COMMIT keep the loop buffer valid
     - retired code stays LIVE
   * - fetch_inval
     - a range invalidate keeps the loop buffer valid
     - fetch returned bytes from a line an invalidate covered
   * - fetch_inval
     - REPART does not wait for fills aimed at the way
     - fill installed into a converted way
   * - fetch_inval
     - OVL_COMMIT keeps the region's queue and F2 entries
     - fetch returned bytes from before the region's commit
   * - fetch_inval
     - OVL_COMMIT seals a region whose transfer failed (Design review, DR-1)
     - fetch returned bytes of a partly written overlay
   * - fetch_inval
     - OVL_LOAD does not refuse the region of the committed PC (Design review,
       DR-3)
     - retired code stays LIVE
   * - fetch_inval
     - F2 does not check the region state
     - retired code stays LIVE
   * - fetch_inval
     - a failed prefetch never frees its slot
     - liveness: fetch settles

Directed tests for the RTL testbench
------------------------------------

Each case below comes from a counterexample or a deliberate bug above. The
AXI memory model must be able to delay the responses of one ID behind those of
another and inject SLVERR on a chosen beat.

* Store-miss fill error before a clean. Store to DRAM line X (miss), then
  clean X by range, then a second store to the same word. Return SLVERR for
  the fill. Expect the imprecise bus-error interrupt with the address of X, the
  clean to complete, all MSHRs free afterwards, and the second store in DRAM
  after a further clean.
* Core reset with a store in an MSHR. Store to DRAM line X (miss) with the fill
  delayed by 100 cycles, then request a core reset from the host. Expect the
  reset to wait for the fill, X to be written back, and DRAM to hold the
  store after the reset.
* Invalidate over a load fill. Load Y (miss) with the fill delayed, DMA write
  to Y, then invalidate the range of Y from the DMA interrupt handler and load Y
  again. Expect the new DMA data.
* Failed load fill abandoned. Load from DRAM (miss), return SLVERR, and raise
  an interrupt before the replay whose handler switches task. Repeat 5 times
  and expect all later DRAM misses to proceed (no MSHR leak).
* DTCM flag bytes. The host writes byte 0 and the core stores byte 1 of the
  same DTCM word, at each relative cycle offset from -6 to +6, with core loads
  to the same bank keeping the system port waiting. Expect both bytes to
  survive and the system write to complete within 4 cycles of waiting.
* Fill behind its own write-back. Dirty line X is evicted by a fill of Z in
  the same set while X is missed again, with the B response for X delayed.
  Expect the fill AR of X only after the B, and the loaded data equal to the
  stores.
* Register write after a TCM store. Store a DMA descriptor word to DTCM and
  then start the channel by a register store, with the DTCM bank kept busy
  by system-port traffic. Expect the DMA to read the new descriptor.
* OVL_LOAD behind prefetched code. Run from region 1, branch to region 0 code
  that is already queued and send OVL_LOAD region=0 while the target blocks of
  the branch are in the queue. Expect those bundles to trap as not LIVE
  rather than execute.
* Two overlay loads. Send OVL_LOAD region=2 and, while its DMA transfer is
  running, OVL_LOAD region=3. Expect the second to be refused with the
  busy-resource code and region 2 to seal normally.
* Failed overlay, then commit. Inject an AXI error into an OVL_LOAD transfer,
  then send OVL_COMMIT. Expect it to fail with TRANSFER and fetches from the
  region to trap. The model also fails a second OVL_COMMIT, but the sequencer
  clears the mark at the first (mailbox protocol, OVL_LOAD and OVL_COMMIT), so
  on the design a second OVL_COMMIT seals the region and sets it LIVE (Known
  issues).
* Invalidate over a straddling bundle. Place a bundle across the end of line
  L0 into line L1, fetch L0 so that the fill of L1 is in flight, rewrite L1 in
  DRAM and invalidate L1 before the fill returns. Expect the bundle to execute
  the new code.
* Loop buffer after a loop-state write. Interrupt a 12-bundle LOOP0 body at
  bundle 6, run a copy loop in LOOP0 in the handler, restore LOOP0 and return.
  Expect the next back edge to execute the code of the main loop.
* REPART with a fill aimed at way 3. Start a miss whose victim is way 3 with
  the fill delayed, then send REPART itcm_ways=1. Expect the command to wait
  for the fill, then region 4 LOADING with no cache line left in way 3.
* Failed prefetch. Return SLVERR for a prefetch beat while fetch waits on that
  line. Expect the imprecise interrupt, no trap, a new demand fill and
  normal execution.
