Verification
============

The top level is checked in lockstep with the reference model. A SystemVerilog
testbench (``dv/tb``) holds mz_dsp, a bus-functional model on every bus port and
a checker that steps the C model over DPI for every retire record. The AP model
runs a command script per test, so a test is a program in the project's
assembly plus the AP's side of the story. Expected values come from the C model
and, for the kernels and the DMAC corners, from NumPy fixed-point versions in
``dv/ref``. Nothing is compared against values taken from the design.

Testbench
---------

The testbench top is ``mz_tb``. It drives the clock, the system reset and the
debug reset, and it holds these models:

===================  ==========================================================
Model                Job
===================  ==========================================================
``mz_ap_bfm``        AP master on the 64-bit slave: INCR, WRAP and FIXED bursts
                     of every size, random gaps before valids, random BREADY
                     and RREADY, ID, RLAST and unexpected-response checks
``mz_axi_mem_bfm``   DRAM behind each 128-bit master: random ready, random
                     latency, reordering across IDs, SLVERR injection
``mz_apb_bfm``       debug host on APB, with the PREADY check of the debug reset
``mz_lockstep``      retire-record checker, kernel timing and cover points
===================  ==========================================================

The D-cache and the DMA are not built yet, so the DMA memory model also fails
the run on any valid from its master. The cache memory model serves the
I-cache. Words of a program image at DRAM addresses are written straight into
the cache memory model and the reference model, since the AP port cannot reach
DRAM.

Every monitor samples at the falling edge and every driver changes one time
unit after the rising edge, so no process races the design's own flops.
Verilator runs with random initial state (``+verilator+rand+reset+2`` and the
test seed). The power-on reset falls before the first edge, and the design's
assertions are switched on once it has been low for four cycles, because
before that every flop holds a random value.

Lockstep checker
~~~~~~~~~~~~~~~~

For every cycle with ``trace_o.retire.valid`` the checker calls ``mzm_step``
and compares the record field by field: PC, length, the raw words, next PC,
trap, and for a trap the cause and fault address, every register and pair
write, immediate register writes, both stores (data masked to the store size),
AG index updates, the control register write and both loop updates. The first
record with a difference stops the run with one line per differing field::

   FAIL test=isa_traps seed=1 cycle=7324 pc=000000cc field=WORD[1] expected=c2b08400 seen=0

The model is kept in step with everything the core does not do itself:

- AP writes into the ITCM are written into the model when their B response is
  OKAY.
- System-port writes into the DTCM are taken from ``trace_o.sys_write`` in
  cycle order. A retire record goes to the model before a system-port write of
  the same cycle.
- A successful OVL_COMMIT sets the region LIVE in the model, and a system reset
  clears the model's memory and sets every region LOADING.
- RUN resets the model's core state at BOOT_PC and enables the checker, and a
  core reset disables it until the next RUN.

A program ends with ``trap 31``. The retire record of that bundle, which the
model must trap on as well, ends the program, and the checker stops stepping.
Programs put a spinning ``j`` at the trap vector (0x400) so the core does not
run unloaded ITCM after the end. A run also fails when no bundle retires for
20,000 cycles while a program runs, or when the whole run passes 3,000,000
cycles.

Running the tests
-----------------

``make test`` runs the suite in ``dv/tests/suite.txt`` and ``make test
TEST=fir64 SEED=3`` one test at one seed. Both call ``dv/run_tests.py``, which
builds the testbench once into ``$BUILD/tb``, assembles each program, runs the
test's own preparation (data images, generated programs), runs the simulation,
runs the test's NumPy check and prints one line per test and seed. The last
line is ``N passed, N failed``, and the exit code is non-zero when any test
failed. A test listed in ``dv/tests/known_fail.txt`` still runs. Its failure is
printed as a known issue and does not fail the suite, and the list is printed
at the end of every run. ``--list`` prints the suite and the list, and
``--model`` runs the programs on the standalone model only, which helps while
writing a test. ``--filelist`` names another design file list.

A test is a folder under ``dv/tests/cases`` with a command script
``test.mbx``, its programs and an optional ``check.py`` holding
``prepare(run)`` and ``check(run)``. A test without a script gets the default
one: random DTCM contents, load of ``<test>.s``, ``OVL_COMMIT region=0``, RUN
at ``start`` and a wait for the end. In a script ``@label`` is replaced by the
label's address and ``{run}`` by the run folder.

Command scripts
~~~~~~~~~~~~~~~

Numbers are decimal or ``0x`` hexadecimal, ``#`` starts a comment, and options
are written ``name=value``.

====================================================  ====================================================
Command                                               Action
====================================================  ====================================================
``load FILE``                                         writes an image (an assembled ``.s`` or an image
                                                      file) through the slave in random INCR bursts and
                                                      single beats, expecting OKAY
``fill ADDR LEN``                                     random bytes through 16-beat bursts
``write ADDR DATA [size=N] [resp=R]``                 one beat of N bytes (default 4), response checked
``read ADDR DATA|- [size=N] [resp=R] [mask=M]``       one beat, response and masked data checked
``burst ADDR type=T len=L size=S [wresp=R rresp=R]``  a write burst with random data and strobes, then the
                                                      same read burst checked byte by byte; responses
                                                      follow the address map unless named (``full=1``
                                                      keeps every strobe)
``bytes ADDR COUNT SPAN``                             COUNT one-byte writes to byte 0 of random words in
                                                      SPAN bytes
``OVL_COMMIT region=N [expect_err=NAME]``             ARG0 to ARG2 and CMD, CMD_STATUS polled until BUSY
                                                      clears, DONE and ERR checked, then REGION_STATE
                                                      checked against the expected states. OVL_LOAD,
                                                      REPART, MPU_COMMIT and DMA_ABORT take their
                                                      arguments by name the same way, and ``CMD code=N``
                                                      sends any code
``run [pc=ADDR]``                                     BOOT_PC, then CORE_CTRL.RUN, and the checker starts
``wait_end [cycles=N]``                               waits for the ``trap 31`` record (default 1,000,000
                                                      cycles)
``reset system|debug [cycles=N]``                     holds the reset for N cycles (default 8)
``reset core``                                        CORE_CTRL.RESET, then CORE_STATUS polled until the
                                                      core is held
``traffic on [base=A bytes=N]`` / ``traffic off``     background writer and reader on a DTCM window
                                                      (default 0x0011_F000, 4 KB), each burst checked
``compare ADDR LEN``                                  reads over the slave compared with the model's memory
``dump ADDR LEN FILE``                                reads over the slave written to a file for a check
``measure START END``                                 kernel window from the first retire at START to the
                                                      last at END
``latency baseline`` / ``latency check extra=N``      stores the worst host read latency so far, then
                                                      checks the later worst against it plus N
``gap PCT`` / ``ready PCT``                           AP gaps before valids and BREADY, RREADY duty
``apb read|write ADDR [DATA]``                        one APB transfer, PREADY required within 200 cycles
``ap_irq 0|1``                                        checks ap_irq_o
``wait N``                                            idles N cycles
``model_poke ADDR DATA``                              changes one model byte (checker self-test only)
====================================================  ====================================================

Expected responses of a burst follow the interface specification. Writes to a
region that is not LOADING get SLVERR, region 4 past the converted ways and
unmapped space get DECERR, reserved host register offsets get SLVERR, and a
write burst gets its worst beat response. The AP model refuses to send an INCR
burst across a 4 KB boundary, which AXI forbids.

Tests
-----

=================  =========================================================  ========
Test               What it checks                                             Findings
=================  =========================================================  ========
lockstep_selftest  one model byte is changed, the run must fail on RD_DATA
boot               reset states, host writes into region 0, OVL_COMMIT,       DR-1
                   SLVERR on the LIVE region, second commit refused, RUN,
                   a DSP-to-AP doorbell with its message and ap_irq_o
host_reset_values  host register values after the system reset
isa_alu            every ALU and immediate form on edge values, fused and
                   zero-extended immediates, dependent chains
isa_mul            all 32x32 multiplies and their latency to a consumer
isa_dmac           DMAC, DMACS and DMUL corners, the 2^47 sum at shifts 0     DR-11,
                   to 63 against NumPy, back-to-back accumulators in both     DR-12
                   slots mixed with DMUL
isa_xsh            funnel shifts, CLS, EXTS, EXTU and chained INS
isa_ldst           every load and store size, linear, modulo and
                   bit-reversed AGs, two AGs in one bundle
isa_ctrl           every branch condition both ways, J, CALL, CALLR, JR, RET
isa_sys            LIH, MTI, MFI, fusion after LIH, MTC and MFC with dropped
                   bits, ISYNC
isa_loop           zero-overhead loops, nested, register counts, zero count
isa_traps          misaligned, unmapped, privilege, illegal bundles of each
                   kind, TRAP codes, BKPT, fetch from a LOADING region and
                   from unmapped space, with RTE back
dr6_store_load     every store size then every load size on the same,         DR-6
                   overlapping and adjacent addresses, in consecutive
                   bundles, one bundle apart and in one bundle
dr7_ag_branch      AG post-modify in bundles with taken and not-taken         DR-7
                   branches, and in the last bundle of a loop body that
                   branches out
dr9_store_offsets  every store size at every offset of a 16-byte row, the     DR-9
                   row read back by the core and the host
bank_conflict      worst host read latency with two core accesses per
                   bundle, against the latency without them plus 5 cycles
dtcm_rmw           host byte writes into words whose other bytes the core     DTCM
                   is storing, every byte checked at the end                  RMW
loop_restore       loop A is left mid-body, loop B runs, loop A's registers   loop
                   are restored and its back edge must fetch loop A's code    buffer
host_bursts        every burst type, size and length into the DTCM, a
                   LOADING ITCM region and the host registers
host_itcm_offsets  every write size at every offset of a LOADING ITCM row     DR-9
                   from the host, the whole row compared each time, and
                   beat pairs that merge into one row
host_read_b2b      back-to-back read bursts without gaps
host_errors        DECERR, SLVERR on a LIVE region, reserved offsets,
                   partial register lanes, a burst with beats of both
                   responses, command errors
host_backpressure  10% BREADY and RREADY, 70% gaps, then full rate
host_parallel      reads and writes in flight together while a program
                   stores to the DTCM
reset_system       system reset with the core running and traffic in          DR-1
                   flight, a burst in the first cycle after it, boot again
reset_core         core reset with the program storing and traffic in         DR-4
                   flight, an access right after, every retired store found
                   in the DTCM, RUN again
reset_debug        debug reset with an APB transfer offered during it,        debug
                   traffic and the program unaffected                         reset
region4            REPART to three ways, a loop in DRAM through the one       R-5
                   cache way left, code in region 4, a core reset and the
                   same run again
reset_core_dram    core reset 3,000 cycles into a 5,000-bundle program in     DR-4
                   DRAM, larger than the I-cache, then the program again to
                   its end
straight           2,000 random bundles of every slot pattern, crossing
                   blocks and lines, timed
branch_cost        three-bundle loop closed by a taken branch whose target
                   crosses a block, extra cycles per taken branch timed
straight_dram      the straight kernel placed in DRAM and run twice, the
                   second pass timed from a warm I-cache
branch_cost_dram   the branch_cost loop placed in DRAM at the same block
                   offset, timed after two passes
call_return        calls from two sites into one function, fails when a
                   predicted call or return costs more than one cycle
loop_cost          nested LOOP0 and LOOP1 bodies of 1 to 6 bundles at every   DR-8
                   start offset, the inner loop set up on every outer pass,
                   fails on any cycle lost at a back edge. Then loops with
                   register counts, with a branch that mispredicts in EX1
                   and with a jump in a buffered body, failing on any cycle
                   lost at a loop exit or at a jump after its first pass
random             constrained random programs of about 600 bundles with
                   branches, counted backward loops, calls, AGs and traps
fir64              the FIR kernel, timed and checked against NumPy
imdct              a 64-point IMDCT by direct sums with nested loops,
                   checked against NumPy
=================  =========================================================  ========

The findings are those of the design review. DTCM RMW, loop buffer and debug
reset are the later cases on read-modify-write atomicity, loop buffers restored
by software and the assertion of the debug reset. reset_debug shows only what
RTL simulation can show of the last one, because a reset edge just before a
clock edge with a request in flight needs gate-level timing.

The random programs keep r0 to r23 for data and reserve r24 to r31 for the DTCM
window base, a zero, the trap resume address, a loop count and the handler's
copies. Every faulting bundle is preceded by a move of its resume point into
r26, and the handler writes it into EPC before RTE, so a program runs through
any number of traps.

Kernels
~~~~~~~

The FIR computes four outputs per pass with the 33-step body unrolled. Each
step is two bundles of {DMAC, DMAC, LD64}, one loading the next sample pair and
one the next coefficient pair, where a coefficient table entry holds the pair
for the odd output in its low word and the pair for the even output in its
high word. The NumPy version forms each output from aligned sample pairs, one
DMAC sum with its shift of 15 per pair, exactly as the DMAC definition reads,
and it must also agree with the plain FIR to within one count per pair. The
IMDCT uses a Q15 basis with the same pair rule and is held to the float IMDCT
within the coefficient rounding.

Later units
~~~~~~~~~~~

These tests wait for their units and are not in the suite yet:

- interrupt latency from irq_i to the first handler bundle, an interrupt on the
  last bundle of a loop body, two requests of rising priority (DR-10) and
  during a stream of DRAM store misses (DR-5)
- error injection on data fills (DR-2), D-cache maintenance against MSHRs still
  filling and a store-miss fill with SLVERR (the D-cache cases of the rules for
  units not built yet). Instruction fills and prefetches with errors run in
  ``test-icache`` only so far
- core reset with DRAM stores buffered and fills in flight, every store in
  DRAM exactly once (DR-4)
- OVL_LOAD with an AXI error mid-transfer and DMA_ABORT during a waiting commit
  (DR-1), DMA abort against another channel on the same bank
- REPART with a transfer into region 4 open (DR-3). The PC case runs in
  ``test-host`` and the core reset with a LIVE region 4 in ``region4``
- a range invalidate from a program, once the reference model knows the
  I-cache registers
- MPU_COMMIT at a bundle boundary and a fused constant in a bundle that takes
  an MPU fault
- dbg_presetn_i falling in every phase of a debugger write into the DTCM
  while the DMA fills frames: the write lands whole or not at all, PREADY is
  low, and no other DTCM word changes (R-6)
- a loop buffer cleared by an I-cache range invalidate and by an MPU set switch
  while its loop runs (R-2, the parts that wait for those units)

Cover points
------------

Each run prints its cover points and the runner adds them up in
``$BUILD/tb/cover.txt``. A point no run reached is printed after the results.

====================================  ==================================================
Points                                Hit when
====================================  ==================================================
bundle_len_1 to _3                    a bundle of that many words retires
slots_xyz                             a bundle fills exactly those slots (explicit NOP
                                      words do not count)
bundle_crosses_block, _line           a bundle spans a 16-byte block or a 64-byte line
branch_taken, branch_not_taken        a control transfer in slot 2 changes the PC or not
loop_setup, loop_back_edge            a LOOP, or a back edge, changes loop state
dmac_back_to_back, dmac_both_slots    consecutive DMACs into one accumulator in a slot,
                                      or DMACs in both multiply slots
store_size_N, two_stores              a store of N bytes, two stores in one bundle
ag_update, two_ag_updates             AG post-modify by one or both memory slots
cr_write, pair_write, imm_write       an MTC, a 64-bit register write, an IRF write
trap_<cause>, trap_slot_1, _2         a trap of that cause, an operation trap by slot
sys_write_during_run                  a host DTCM write while a program runs
host_incr, _wrap, _fixed, _narrow,    AP bursts of each kind, narrower than 8 bytes,
_unaligned, _long_burst, _exclusive   with an unaligned start, of 16 beats or more, with
                                      AxLOCK
host_okay, _slverr, _decerr           each response seen by the AP
reset_system_with_traffic,            each reset applied while its kind of work was in
reset_core_while_running,             flight
reset_debug_with_apb
====================================  ==================================================

Results
-------

These are the numbers of ``make test`` on the RTL as committed, on the 8-core
build host. The lockstep suite ends with 47 passed, 0 failed and one listed
known issue, and every cover point is hit.

====================================  ===================  ===============================
Measurement                           Result               Target
====================================  ===================  ===============================
fir64 kernel, seeds 1 and 2           18,755 cycles,       at least 2.5 MACs per cycle,
                                      3.49 MACs per cycle  at most 26,215 cycles
straight, seeds 1 and 2               1.000 bundles per    1.0
                                      cycle
branch_cost, after two passes         0.50 extra cycles    at most 1
                                      per taken branch
straight_dram, seeds 1 and 2, warm    1.000 bundles per    1.0
I-cache                               cycle
branch_cost_dram, after two passes    0.50 extra cycles    at most 1
                                      per taken branch
call_return, after two passes         0.00 extra cycles    at most 1
                                      per taken transfer
loop_cost, seeds 1 and 2              0.000 extra cycles   no bubble at loop end
                                      per back edge, 0 at
                                      144 loop exits
imdct kernel, seeds 1 and 2           2,177 cycles         none
random, seeds 1 to 5                  all in lockstep      none
cover points                          55 of 55 hit
====================================  ===================  ===============================

The one known issue is ``bank_conflict``. Its check allows a host read 5
cycles over the latency it has without core traffic, and a read that waits
behind a host write queued ahead of it on the in-order system port takes 14
cycles against that budget of 12. The bound of the specification, 4 waiting
cycles for one system request, is measured directly in the TCM unit test,
where no request waited longer. Whether the test should allow for the queued
write or the host should let reads pass writes is not settled.

Interrupts, caches, DMA, MPU, debug and the commands other than OVL_COMMIT are
not tested.

Mutation
--------

``dv/mutants/table.csv`` holds 30 one-line faults, drawn with shuf by
``dv/mutants/draw_mutants.py`` over fetch, issue and execute, the execute leaf
units, the LSU, the TCMs and the host, 15 of them in control logic. Each names
the test that must catch it. ``make mutants`` applies each to a copy of the
tree and runs that test, and ``make mutants-ci`` does the same for the units
listed in ``dv/mutants/ci_units.txt``, which are all six. A row whose test
still passes is proved equivalent with ``dv/mutants/equiv_mutant.py`` (a Yosys
equivalence check of the enclosing module) and listed in
``dv/mutants/equivalent.txt``, and CI runs the proof again.

The last run gave 27 killed and 3 proved equivalent. The three are loop bounds
moved one past the end of an array (M04, M05, M18). A write past the end has
no effect, and a read past the end returns X, which the mutated condition
treats as false. The proof of M05 depends on that rule for the read. The draw
first left M09 alive, which makes a CALL look like a jump to the return stack.
Only prediction changes, so no lockstep test saw it, and ``call_return`` was
added to time calls and returns from two call sites. It kills M09.

Decisions
~~~~~~~~~

The specification left these open, and the tests take them as follows:

- CORE_STATUS.HALTED is set only by a debugger halt, so a core held after the
  system reset reads CORE_STATUS = 0.
- The store data of a retire record is compared only in the bytes the store
  writes.
- Cause and fault address are compared only for a trapped bundle.
- A retire record and a system-port DTCM write in the same cycle reach the
  model in that order. Tests never let the core read a byte that the host
  writes while the program runs.
- The system port's starvation bound is checked from the AXI side as at most
  5 cycles of extra read latency (4 waited cycles and the winning one) over the
  worst latency without core traffic.
- After the system reset the contents of the TCMs are unknown, so every test
  writes the memory it reads.

The directed tests derived from the Murphi counterexamples and deliberate bugs
are listed in the model checking note under "Directed tests for the RTL
testbench". Those that need the caches, the DMA or the loop buffers join the
suite with their units. The DTCM flag-byte case runs now as ``dtcm_rmw``.
