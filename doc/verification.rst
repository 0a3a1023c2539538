Verification
============

The top level is checked in lockstep with the reference model. A SystemVerilog
testbench (``dv/tb``) holds mz_dsp, a bus-functional model on each bus port and
a checker that steps the C model over DPI for each retire record. The AP model
runs a command script per test, so a test is a program in the DSP assembly
language together with the script of the AP. Expected values come from the C
model and, for the kernels and the DMAC corners, from NumPy fixed-point
versions in ``dv/ref``. Nothing is compared against values taken from the
design. Where the specification allows more than one outcome, the model gives
the set of legal values and the checker fails on a value outside it (see
Values the model leaves open).

Testbench
---------

The testbench top is ``mz_tb``. It drives the clock, the system reset and the
debug reset, and it holds these models:

===================  ==========================================================
Model                Job
===================  ==========================================================
``mz_ap_bfm``        AP master on the 64-bit slave, with INCR, WRAP and FIXED
                     bursts of every size, random gaps before valids, random
                     BREADY and RREADY, and checks of ID, RLAST and unexpected
                     responses
``mz_axi_mem_bfm``   DRAM behind each 128-bit master, with random ready, valid
                     and latency from the seed, reordering across IDs, W ahead
                     of AW, and errors and delays on chosen addresses. It
                     checks the burst shapes and IDs of its master and the
                     store order per byte.
``mz_axi_check``     AXI rules on both masters (valid held with a stable
                     payload, no INCR burst across 4 KB, WRAP lengths, sizes,
                     ID ranges, DRAM addresses only)
``mz_apb_bfm``       debug host on APB, with the PREADY check of the debug reset
``mz_lockstep``      retire-record checker, kernel timing and cover points
``mz_dma_model``     transaction-level model of the DMA channels, which
                     predicts every burst and every row a channel lands
                     (package ``mz_dma_model_pkg``)
``mz_sys_predict``   predicted system-port writes of the AP, the debugger and
                     the DMA, matched against the trace (package
                     ``mz_sys_predict_pkg``)
===================  ==========================================================

Both memory models read and write one DRAM image (``mz_dram_pkg``), so the DMA
and the caches see the writes of the other side. A byte not yet written reads
as a hash of its address, and the reference model uses the same hash, so the
two agree without loading DRAM first.

Both memory models take the rising edge in one block of ``mz_tb``, the cache
model first. Verilator gives ``$urandom`` one stream for the whole model, and
as two blocks of their own the models ran in an order that Verilator chose for
each build. A unit netlist in the top could swap that order and hand each model
the other's numbers. The fixed order also decides which model sees a DRAM
write of the other in the same edge.

The memory model of the cache master also checks the rules of that master:

- Fills are 64-byte WRAP bursts, and write-backs are 64-byte INCR bursts from
  the line base with every strobe set.
- The D-cache keeps one transaction per ID.
- No read overlaps a write that still waits for its B response.
- A second I-cache read of a line while the first is out fails, unless the
  first returned an error beat or a range invalidate or OVL_COMMIT has started
  since it was accepted, because its buffer then answers no fetch.

The memory model of the DMA master checks INCR bursts of at most 8 beats,
every strobe and at most four bursts open.

Monitors sample at the falling edge and drivers change one time unit after
the rising edge, so no process races the flops of the design. Verilator runs
with random initial state (``+verilator+rand+reset+2`` and the test seed). The
power-on reset falls before the first edge, and the assertions of the design
are switched on when it falls, because before that each flop holds a random
value. A flop whose reset input is already low when simulation starts sees no
falling edge and takes the reset at the first clock, so the checks in the
design of what a port does in reset start one edge into the reset. The
testbench checks the ready outputs of the slave in each cycle of each reset.

Lockstep checker
~~~~~~~~~~~~~~~~

For each cycle with ``trace_o.retire.valid`` the checker calls ``mzm_step``
and compares the record field by field: PC, length, the raw words, next PC,
trap, and for a trap the cause and fault address, all register and pair
writes, immediate register writes, both stores (data masked to the store size),
AG index updates, the control register write and both loop updates. The first
record with a difference stops the run with one line per differing field::

   FAIL test=isa_traps seed=1 cycle=7324 pc=000000cc field=WORD[1] expected=c2b08400 seen=0

The model is kept in step with everything the core does not do itself:

- System-port writes into both TCMs land in the model in the cycle they
  appear on ``trace_o.sys_write`` or ``trace_o.itcm_write``, with the address
  and data that the AP, debugger or DMA prediction gave (see Predicted
  writes). A retire record goes to the model before a system-port write of
  the same cycle.
- DMA writes into DRAM land in the model at their W beat, with the data that
  the DMA model predicted, unless the burst gets an error response.
- Image words at DRAM addresses, ``dram_fill`` and ``dram_write`` go into the
  DRAM image and the model at once.
- A successful OVL_COMMIT sets the region LIVE in the model, and a system reset
  clears the memory of the model and sets all regions LOADING.
- AP writes into the host registers and the MPU block reach the model in the
  cycle the slave accepts the beat, so a doorbell is pending in the model
  before any entry it causes. A lane with a partial strobe is skipped, as the
  slave refuses it.
- The irq_i value of the testbench reaches the model in the cycle it changes.
- The edge inputs of sources 16 to 31 (``trace_o.irq``) are applied after the
  retire record of their cycle, and an input that reads 1 after 0 makes its
  source pending in the model. A core reset in the model starts the inputs
  from zero again.
- An MPU set switch (``trace_o.mpu.sw_valid``) is applied after the retire
  record of its cycle. It must name the set of an MPU_COMMIT that the AP has
  written and not yet seen end, and any other switch fails the run.
- A debugger write of a register or DPC is applied when its APB write ends,
  with the value the testbench wrote, because a read can follow before
  ``trace_o.dbg`` reports the write. The trace must then show the same
  register and the value the model kept.
- RUN resets the core state of the model at BOOT_PC and enables the checker,
  and a core reset disables it until the next RUN.

Because the raw words of each record are compared with the memory of the model
at that bundle, a fetch that returns bytes of a region that is not LIVE, or of
an I-cache line whose DRAM bytes changed and which an invalidate covered,
fails the run as a WORD mismatch. Tests that change code in DRAM do so while
the core runs elsewhere, and they invalidate before the core runs it again.

Predicted writes
~~~~~~~~~~~~~~~~

Each write that reaches a TCM through the system port, and each burst on the
DMA master, is predicted by the testbench before the design makes it. The trace
only says when a write lands. Its address and data must be those of the next
predicted write of one requester, and the model then takes the predicted bytes.
A write that matches no requester stops the run::

   FAIL test=dma_selftest seed=1 cycle=7274 field=SYS_WRITE addr=00112000 source=any expected=next write of a requester: dma ch0 00117f00=f2f3f0f1f6f7f4f5fafbf8f9fefffcfd seen=ffff/f2f3f0f1f6f7f4f5fafbf8f9fefffcfd

The predictions come from three places.

- The AP side. Each W beat the slave accepts into the DTCM, or into an ITCM
  region that the address map answers OKAY, becomes one write of its row, in
  beat order, with the strobed lanes of the beat. Two halves of one row from
  one burst may land as a single write, and in the ITCM they must, so a pair
  is tried first there. Bytes of an ITCM write outside the predicted lanes are
  the read-modify-write of the row and must equal the model.
- The debugger. A MEM_DATA write over APB to a TCM word the map answers OKAY
  becomes one word write at MEM_ADDR, and a PSLVERR withdraws it. The write
  that ``reset debug_busy`` leaves in flight may land or not, while a write
  held open across the reset by ``reset_into`` must land exactly once.
- The DMA model (``dv/tb/mz_dma_model_pkg.sv``), described below.

The writes of the AP are kept in order, as are those of the debugger and of
each DMA channel. The order between requesters is free, as the interface
specification leaves it (round robin on the system port). At the end of each
test a prediction that did not land fails the run, as does a channel still
running.

The DMA model
^^^^^^^^^^^^^

The DMA model follows each channel at transaction level. It sees the channel
register stores of each retired bundle (DESC, START, ABORT and the W1C of
FRAME), the OVL_LOAD and DMA_ABORT commands the AP sends, the address and
response handshakes of the DMA master and the R data the memory model returns.
It reads descriptors from the DTCM of the model when the channel would, which
is at START, at the end of the descriptor before, or when the core clears
FRAME for a descriptor with WAIT. From the descriptor it walks rows and
strides, cuts each row into bursts of at most 8 beats that end at the row end
and at a 4 KB boundary, and checks:

=============================  =================================================
Check                          Rule
=============================  =================================================
``field=AR``, ``field=AW``     each burst of a channel is its next predicted
                               burst, address and length, in transfer order
``field=SYS_WRITE``            each row a channel writes into a TCM is the TCM
                               row of its next R beat with that beat's data
``field=WDATA``                each W beat carries the source row as the model
                               holds it when the burst's AW is taken
``field=DMA_DONE``             an edge of source 16 + n comes with a descriptor
                               with IRQ completed in the model, or an error,
                               within 16 cycles, so its rows must have landed
``field=DMA_ROW``,             at the end of the test no row is still due and
``field=DMA_END``              no channel is running
=============================  =================================================

A read transfer completes in the model when its last row has landed, and a
write transfer at its last B response. The model then sets FRAME where IRQ is
set, stops at LAST, waits for FRAME to be cleared where WAIT is set, and
otherwise reads NEXT. An overlay load is one row of ``len`` bytes from ``src``
to the region base with LAST set.

Errors and aborts follow the DMA microarchitecture. A bad descriptor moves
nothing. An R beat that is not OKAY drops that beat and all later ones of the
channel, and a row the address map refuses (a region that is not LOADING, past
the converted ways or outside a memory) does not land. After an abort, an error,
or in a descriptor with a failing row, the rest of the transfer may land or
not, but what lands must still be the next row in order, so the landed bytes
form a prefix and the hole of the failing row is the only gap. The other
channels are not touched.

Interrupts
~~~~~~~~~~

The model keeps a copy of mz_irq, with the enables, priorities, edge pending
bits, level stack, doorbells and lines. An entry has a separate record (irq
set), and the checker first asks the model whether the entry was legal after
the last bundle, which needs the source pending, enabled and more urgent than
ILEVEL, and STATUS.IE set. It then compares the interrupted PC, checks that
the record writes nothing, enters the handler in the model and compares
next_pc with the vector. An illegal entry fails the run::

   FAIL test=irq_selftest_entry seed=1 cycle=1893 pc=00002044 field=IRQ expected=no entry seen=source 32 (not pending, ilevel 8, pending 00000000_00000000, unsure 00000000)

In each cycle the checker also asks the model which request it would take.
A request that stays takeable for more than 16 cycles without an entry fails
the run, with four allowances:

- Core stores into the interrupt block and W1C stores to A2D_PENDING take
  effect when they leave the store buffer. Until a core-local load retires, or
  32 cycles have passed, an entry that was legal before those stores is also
  accepted, and no wait is counted.
- irq_i is registered and then chosen in two stages, so a line that fell in
  the last three cycles still counts as pending for an entry.
- A WFI lets the next bundle run only where IE is clear and a request would
  wake it. With IE set an entry must come first.
- No wait is counted from the CORE_CTRL.RESET write on, because the commit
  stage takes no entry during the core-reset sequence.

RETI issues only once all stores of older bundles have left the store
buffer, so the model takes each core store into the interrupt block as
drained when a RETI bundle retires, before the stores of that bundle. A
source that a handler clears and then returns from is therefore judged
strictly, and a second entry of it fails the run.

Two cases leave an edge source undecided, and for these the model keeps an
unsure bit:

- an edge that rose while a W1C of its bit to IRQ_PENDING0 may still have sat
  in the store buffer, which is pending only where the edge came after the
  drain
- an edge that rose between the CORE_CTRL.RESET write and the core reset in
  the model, which may have met the reset

An unsure source is accepted at entry but not demanded by the wait bound,
and a load of IRQ_PENDING0 may read its bit either way. A new edge of the
source or its entry makes it sure again.

A load of IRQ_PENDING0 reads the register before its bundle commits, so a bit
whose edge rose before one of the last three records may read either way as
well. The model marks these bits and the unsure ones for the loaded register.
The checker compares the other bits of the word, and only when they agree does
the model take the loaded value.

Edge sources
~~~~~~~~~~~~

Besides following the edges, the testbench counts the rising inputs of each
source from 16 to 31 in ``trace_o.irq`` and checks each against what caused
it, as far as the testbench sees the cause. A rise of any other source from
16 to 31 fails the run.

======  ==========================================================================
Source  Check at each rising input
======  ==========================================================================
16-23   a descriptor of channel n with IRQ set ended, or the channel got an
        error response or met a bad descriptor, since the channel's last edge
24      no more edges than DCTRL writes with IRQ set and bundles that hit a
        watchpoint with IRQ set (checked a cycle later, after the bundle's
        record), and the count reaches the DCTRL writes within 8 cycles of
        each
25      PERF_IRQ_EN, as the debugger last wrote it, is not zero
26      no more edges than D-cache fills (IDs 8 to 11) and write-backs (IDs
        12 and 13) answered with an error on the cache master
27      no more edges than commands the AP saw end plus the one it has
        written, and every command whose end the AP reads shows its edge
        within 8 cycles
======  ==========================================================================

The testbench follows the descriptors of each channel in the DTCM of the model
from the START of the core, at DESC as last stored or at the descriptor in use
when DESC was not stored since. It counts the bytes of the descriptor in use
off the R beats and the B responses (with their AW lengths) of the channel ID
on the DMA master. When they reach ROWS times ROW_BYTES, the descriptor has
ended and the walk goes on at NEXT unless LAST is set. A descriptor that moves
nothing ends at once, and one that breaks the DESCRIPTOR rules stops the walk
and counts as an error.

``expect_edges`` compares the count of a source with the number the test
expects from its set-up, for example one per descriptor with IRQ set.

The debug checks are made from the records as well. A bundle at an enabled
breakpoint must not retire unless it is the first after RESUME or STEP, from
three cycles after the breakpoint register was written. A committed BKPT with
BKPT_EN set, and a bundle whose load or store matches a watchpoint, must have
dbg_halt set. dbg_halt on any other bundle needs a halt or step request from
the script. No wait for an interrupt is counted from HALT to RESUME.

A program ends with ``trap 31``. The retire record of that bundle, which the
model must trap on as well, ends the program, and the checker stops stepping.
Programs put a spinning ``j`` at the trap vector (0x400) so the core does not
run unloaded ITCM after the end. A run also fails when no bundle retires for
20,000 cycles while a program runs, or when the whole run passes 3,000,000
cycles.

Store order in DRAM
~~~~~~~~~~~~~~~~~~~

For each DRAM byte the core stores, the testbench keeps the list of values the
byte may hold: its DRAM value before the first store, then each retired store
in order, then each DMA write. A byte that the cache master writes must match
an entry at or after the last one it matched. A write-back of stale data after
newer data therefore fails the run, as does a write of a value that was not
stored. A byte that the core has not stored may only be written with its
current DRAM value. At the end of each run every DRAM byte that the core did
not store must equal the model, and ``dram_compare`` after a clean (the
core-reset sequence cleans the whole D-cache) compares every byte. Bytes of a
write that got an error response are left out, because the D-cache reports and
drops them.

A D-cache fill that ends with an error installs nothing and drops the store
bytes its MSHR held, which then read from DRAM again. A store still in the
store buffer is kept. At the last read beat of the fill the testbench compares
each byte of the line in the model with DRAM:

- A byte that agrees needs nothing.
- A byte the core never stored must agree, and one that does not fails the
  run (``field=FILL_ERROR``).
- A stored byte that DRAM does not hold yet is left open. The model keeps the
  newest store and the DRAM value beside it, and the next load of the byte
  settles it (see Values the model leaves open). A store or a system-port
  write to the byte settles it as well, and ``dram_compare`` accepts either
  value.

Cache and DMA registers
~~~~~~~~~~~~~~~~~~~~~~~

The model holds the registers that software writes (IC_LOCK, IC_INV_ADDR,
IC_INV_LEN, DC_START, DC_END) and reads them back. The status registers
(IC_INV_CTRL, DC_STATUS, DC_ERR, DC_ERR_ADDR and the DMA channel registers other
than CTRL) change at times set by DRAM, a walk or a channel, so a load of one
gets the set of values that the rules of the interface specification (Reading
the D-cache status, Reading the channel status) allow at that point. The model
keeps a window per operation, which a start opens and the first load that reads
BUSY 0 closes:

- IC_INV_CTRL may read BUSY 1 only inside the window of a START.
- DC_STATUS inside the window reads BUSY 1 with a set count between the last one
  read and the size of the walk, or BUSY 0 with the full count. Outside it
  reads the count the last walk ended with. A DC_CMD write inside the window
  adds the size of the new walk, because it may have been dropped.
- DC_ERR and DC_ERR_ADDR are kept as a list of states, oldest first. A failed
  D-cache fill (its last read beat on the cache master) adds a state with
  PENDING set and WB clear, because its MSHR may or may not have held store
  bytes. A write-back with a B response other than OKAY adds one with both set.
  A load may read any state in the list, and the states older than the first
  it matches are dropped.
- For the DMA channels the reference model holds no transfer state, so the DMA
  model of the testbench gives the reference model, at each change, the phase
  of each channel (idle, running, or stopped and ending at a time the model
  cannot tell), the ends the run may have, FRAME, the landed bytes of the
  current descriptor, the largest descriptor, COUNT and DESC. While the DMA
  model runs a chain that a core START began, STATUS must read BUSY 1. Once the
  chain has ended at the ports, or the channel was stopped by an abort or an
  error, STATUS may also read BUSY 0 with one of the ends, and a load that does
  so closes the window and fixes the end.
- Inside a window COUNT may read any value from the last one read to the
  model's count, DESC any descriptor address since the START, and BYTES any
  multiple of 16 below the next power of two above the largest descriptor.
  BYTES is checked by the loose-bit check, since that set is too large to list.
  Outside a window all four registers are exact.
- The DMA model ends a descriptor when its last row lands, but the channel
  ends it only when the last system-port response is back, and the ABORT store
  reaches the channel a cycle before its retire record. An ABORT that retires
  within 4 cycles of a descriptor end may therefore have won (DMA
  microarchitecture, Abort), so the run may also end with COUNT one less, BYTES
  the full size and DESC the address of that descriptor, and FRAME either way
  where that descriptor has IRQ. The first load after the window of COUNT, BYTES
  or DESC that tells the two ends apart fixes one of them.

A W1C of DONE, ERROR or ABORTED, or an ABORT, inside a window leaves that bit
free until the next START, because the write may reach the channel before or
after its end. An OVL_LOAD run reaches the DMA model at the CMD write, before
the sequencer starts the channel, so until a load reads BUSY 1 the set also
holds the STATUS and COUNT from before the command. A set of more than 256
values (a COUNT far behind the model, or more than 32 DC_ERR states) cannot be
listed and fails its check.

A FETCH_BUS or LOAD_BUS trap is expected only where the cache port answered a
read of that block (fetch) or line (load) with an error. In that case the
checker tells the model to take the trap for that one bundle, and anywhere
else the trap is a mismatch. Maintenance walks change nothing in the memory of
the model, so tests invalidate only lines without dirty data and write DRAM from
outside only where the core does not hold the line. Channel starts reach the
DMA model (see Predicted writes). Words of a program image at DRAM addresses
are written straight into the cache memory model and the reference model,
since the AP port cannot reach DRAM.

Values the model leaves open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the cases below the specification allows more than one value. The model
computes the whole set, and the checker fails the run on a value outside it
with the set in the failure line::

   FAIL test=sync_selftest seed=1 cycle=305 pc=0000000c field=RD_DATA[1] expected=one of 5 seen=0

Only a value inside the set is taken into the model, so that the run goes on
with the choice of the design. A load of a sync word reads its DTCM bank after
the bundle before it commits and before its own commit, so the set holds the
value of the word at the previous record and its value after each system-port
write traced since. The model keeps 16 values per word, and a load of a word
that took more counts as a failure. A load of open bytes may give any mix of
their two values. Its bytes then hold what the design read.

.. list-table::
   :header-rows: 1

   * - Place
     - What the design's value chooses
     - Legal set the model gives
     - Check shown firing
   * - load of a ``sync_word`` word
     - which AP writes the load saw
     - the value at the previous record and after each later system-port write
     - ``sync_selftest`` (model copy of the word changed)
   * - load of IRQ_PENDING0
     - whether the load saw an edge of the last three records or an unsure
       edge
     - the model's word with those bits free
     - row F6 of ``make test-faults`` (bit 16 follows bit 27 in a copy of
       mz_irq)
   * - load of a DRAM byte left open by a failed fill
     - whether the failed MSHR held the store (dropped) or the store buffer
       did (kept)
     - per byte the newest store or the DRAM value at the last read beat
     - ``dcache_errors`` on a scratch testbench whose DRAM value is off by one
   * - failed fill, byte the core never stored
     - nothing
     - the model's byte, which DRAM must hold
     - ``fill_error_selftest`` (model byte changed)
   * - MPU set switch
     - the cycle of the switch
     - the set of the open MPU_COMMIT, none while no command is open
     - ``mpu_switch_selftest`` (ARG0 and CMD written as plain registers)
   * - DPC read after a DPC write
     - nothing
     - the written value with bits 1:0 clear
     - ``debug_dpc`` on a scratch testbench that applies the write at the
       trace record only
   * - load of IC_INV_CTRL
     - whether the invalidate had ended
     - 0, and 1 inside the window of a START
     - scratch model that opens no window at START
   * - load of DC_STATUS
     - how far the walk had gone
     - BUSY 1 with the sets from the last count read to the size of the walk,
       BUSY 0 with the size, and only the last size outside the window
     - scratch models that open no window at DC_CMD, or give a walk one set
       less
   * - load of DC_ERR or DC_ERR_ADDR
     - whether a failed fill held store bytes, and how soon the register
       changed
     - each state in the list from the first one a load matched
     - scratch models that leave out write-back errors, or give each failed
       line 64 bytes higher
   * - load of a DMA channel's STATUS
     - when the run ended and, after an abort or an error, how
     - BUSY 1 while the chain runs in the DMA model, then also BUSY 0 with each
       end the run may have, and only the end read first after the window
     - scratch models that report DONE as ERROR, or keep every run running
   * - load of a DMA channel's BYTES, COUNT or DESC
     - how far the chain had gone
     - inside the window BYTES with bits 3:0 and those above the largest
       descriptor clear, COUNT from the last read to the model's, DESC any
       address since START, and the model's value outside it, or the end one
       descriptor short after an ABORT at a descriptor end
     - scratch models that add 16 to BYTES, 1 to COUNT or 0x20 to DESC, or
       divide the largest descriptor by 16

Refused lines
~~~~~~~~~~~~~

An access that the MPU refuses may not reach the cache master. A test names
the DRAM lines that no permitted access of its program can reach, and
``mz_axi_check`` on the cache master fails the run when an AR covers one of
them. The check is made in the cycle the AR is first presented, because the
interconnect sees it from then on, and it covers every 64-byte line of the
burst. The failure line gives the cycle, ARADDR, ARID and the line::

   FAIL test=mpu_bus_load seed=1 cycle=3737 port=cache field=ARADDR addr=80040000 id=8
   line=80040000 expected=no read of a refused line seen=read

A program declares the lines with one or more lines ``#refused FIRST LAST``,
the first and last byte of a run of whole lines, which the assembler reads as
a comment. ``dv/run_tests.py`` collects them from every program the script
loads and passes them to the testbench as ``+refused=<run>/refused.txt``. The
testbench fails on a range that is not made of whole DRAM lines. The lines come
from the program and its MPU sets, not from the design, and we declare a line
only when all of these hold:

- Both of its 32-byte granules are refused to every access type and privilege
  that the program uses, in every set that can be active while it runs.
- No permitted fetch lies in the line before it or close below it, because the
  I-cache prefetches the next line after a demand miss and after the first hit
  in a prefetched buffer (Cache microarchitecture, Next-line prefetch), and
  fetch runs on past a block until a branch or a trap redirects it.
- No permitted load or store of the program can address it. Bundles on a
  mispredicted path are dropped before EX1, so only fetch runs ahead of the
  program.

``mpu_bus_prefetch`` leaves out the second rule on purpose. Its permitted code
ends on the last word below each declared range, because a fetch or prefetch
that the MPU refuses may read nothing (MPU microarchitecture, Fetches and the
bus), and this test checks that rule. With mutation row M55 applied to a copy
of the RTL, it fails at seed 1 on an AR of line 0x8008_0000, the run-ahead
demand fill above the supervisor code (cycle 3,777).

The lockstep checker also counts MPU traps whose FADDR lies in a declared line
(cover point ``mpu_fault_refused_line``), so a test can show that its refused
lines were in fact probed. ``refused_selftest`` declares a line that its
program is allowed to read, and it passes only when the check stops the run
on that read.

AXI rule self-test
~~~~~~~~~~~~~~~~~~

``make axi-selftest`` (``dv/axi_selftest/run_axi_selftest.py``) shows that each
of these rules fires. It copies the testbench into ``$BUILD/axi_selftest``, puts
``dv/axi_selftest/mz_axi_faults.svh`` between each master port of mz_dsp and its
memory model in the copy of mz_tb, builds the copy once and runs one short test
per fault, chosen with ``+axi_fault=<name>``. The design and the committed
testbench are not changed.

The faults below are deliberate test bugs. Most change what the master drives
on its way to the model, and a few repeat a transaction that the master has
just made or offer an extra one while the channel of the master is idle, so the
handshake rules stay intact. The two response rules see a wrong ID on the
checker input only, because a real wrong response would reach the design.

A row passes only when the first failure of its run is the rule named, and each
test also runs once without a fault and must pass. The target fails when a
patch of the copy does not apply, the build fails, a control run fails or any
rule does not fire.

The fifth burst of ``bursts_outstanding`` is the next read that the DMA model
expects of a running channel, offered early while the memory model holds four
bursts. The burst prediction accepts it, so the limit is the only rule it
breaks.

The table gives the first failure of each row in a run of ``make
axi-selftest`` at seed 1 on the current testbench, in which all 28 rules fired
and the four control runs passed. An earlier run with the same first failures
took 2 min 37 s of wall time, most of it the build, while other jobs kept the 8
cores busy. The target is not part of CI (Known issues, Weaknesses of
verification).

.. list-table::
   :header-rows: 1

   * - Rule
     - Checker
     - Deliberate fault
     - Applied in
     - First failure (test, cycle)
   * - ID range of the port
     - mz_axi_check
     - ARID of the DMA master with bit 3 set
     - mz_tb copy, port to model
     - ``field=ARID expected=0..7 seen=8`` (dma_abort_bank, 6625)
   * - AxSIZE at most 16 bytes
     - mz_axi_check
     - ARSIZE 5 (32 bytes) on D-cache fills
     - mz_tb copy, port to model
     - ``field=ARSIZE expected<=4 seen=5`` (dram_smoke, 132)
   * - DRAM addresses only
     - mz_axi_check
     - AWADDR of the DMA master moved to 0x0011_8000
     - mz_tb copy, port to model
     - ``field=AWADDR expected=DRAM seen=00118000`` (dma_abort_bank, 6639)
   * - no INCR burst across 4 KB
     - mz_axi_check
     - ARADDR of DMA reads of two or more beats moved to offset 0xFF0 of the page
     - mz_tb copy, port to model
     - ``field=ARADDR addr=80600ff0 len=7 size=4 crosses a 4 KB boundary`` (dma_abort_bank, 6625)
   * - WRAP length 2, 4, 8 or 16
     - mz_axi_check
     - ARLEN 2 (three beats) on D-cache fills
     - mz_tb copy, port to model
     - ``field=ARLEN expected=1,3,7,15 for WRAP seen=2`` (dram_smoke, 132)
   * - WRAP address aligned to the size
     - mz_axi_check
     - bit 0 of the D-cache fill address set
     - mz_tb copy, port to model
     - ``field=ARADDR expected=aligned WRAP seen=80000001`` (dram_smoke, 132)
   * - FIXED length at most 16
     - mz_axi_check
     - DMA reads sent as FIXED bursts of 17 beats
     - mz_tb copy, port to model
     - ``field=ARLEN expected<=15 for FIXED seen=16`` (dma_abort_bank, 6625)
   * - no reserved AxBURST
     - mz_axi_check
     - AWBURST 3 on the DMA master
     - mz_tb copy, port to model
     - ``field=AWBURST seen=reserved`` (dma_abort_bank, 6639)
   * - AWVALID held until AWREADY
     - mz_axi_check
     - AWVALID of a write-back dropped for one cycle while AWREADY is low
     - mz_tb copy, port to model
     - ``field=AWVALID expected=held seen=dropped or changed`` (dram_smoke, 2083)
   * - WVALID held until WREADY
     - mz_axi_check
     - WVALID of the DMA master dropped for one cycle while WREADY is low
     - mz_tb copy, port to model
     - ``field=WVALID expected=held seen=dropped or changed`` (dma_abort_bank, 6642)
   * - AR payload stable until ARREADY
     - mz_axi_check
     - ARADDR of a waiting DMA read changed for one cycle
     - mz_tb copy, port to model
     - ``field=ARVALID expected=held seen=dropped or changed`` (dma_abort_bank, 6663)
   * - R only for an open read of its ID
     - mz_axi_check
     - RID 15 on every cache read beat
     - mz_axi_mem_bfm copy, checker input
     - ``field=RID seen=15 with no read open`` (dram_smoke, 156)
   * - B only for an open write of its ID
     - mz_axi_check
     - BID 15 on every cache write response
     - mz_axi_mem_bfm copy, checker input
     - ``field=BID seen=15 with no write open`` (dram_smoke, 2124)
   * - 16-byte beats
     - mz_axi_mem_bfm
     - ARSIZE 3 (8 bytes) on D-cache fills
     - mz_tb copy, port to model
     - ``field=AR seen=bad size`` (dram_smoke, 133)
   * - fills are 4-beat WRAP bursts
     - mz_axi_mem_bfm
     - I-cache fills sent as INCR
     - mz_tb copy, port to model
     - ``field=AR seen=bad fill burst`` (straight_dram, 167)
   * - D-cache reads on IDs 8 to 11
     - mz_axi_mem_bfm
     - D-cache fills sent on ID 12
     - mz_tb copy, port to model
     - ``field=AR seen=bad read ID`` (dram_smoke, 133)
   * - one D-cache transaction per ID (read)
     - mz_axi_mem_bfm
     - the first D-cache fill sent again while it is open
     - mz_tb copy, port to model
     - ``field=AR seen=bad second D-cache transaction on one ID`` (dram_smoke, 153)
   * - no second I-cache read of a line while one is out
     - mz_axi_mem_bfm
     - the first I-cache fill sent again while it is open
     - mz_tb copy, port to model
     - ``field=AR seen=bad second I-cache read of one line`` (straight_dram, 171)
   * - write-backs are 4-beat INCR bursts from the line base
     - mz_axi_mem_bfm
     - write-backs sent as WRAP
     - mz_tb copy, port to model
     - ``field=AW seen=bad write-back burst`` (dram_smoke, 2088)
   * - write-backs on IDs 12 and 13
     - mz_axi_mem_bfm
     - write-backs sent on ID 14
     - mz_tb copy, port to model
     - ``field=AW seen=bad write ID`` (dram_smoke, 2088)
   * - one D-cache transaction per ID (write)
     - mz_axi_mem_bfm
     - the first write-back's AW sent again while it is open
     - mz_tb copy, port to model
     - ``field=AW seen=bad second D-cache transaction on one ID`` (dram_smoke, 2097)
   * - DMA bursts are INCR of 1 to 8 beats
     - mz_axi_mem_bfm
     - DMA reads of 8 beats lengthened to 9
     - mz_tb copy, port to model
     - ``field=AR seen=bad DMA burst`` (dma_abort_bank, 6625)
   * - every write strobe set
     - mz_axi_mem_bfm
     - WSTRB bit 0 of the DMA master cleared
     - mz_tb copy, port to model
     - ``addr=80620000 field=WSTRB expected=ffff seen=fffe`` (dma_abort_bank, 6642)
   * - WLAST on the last beat only
     - mz_axi_mem_bfm
     - WLAST of the DMA master cleared
     - mz_tb copy, port to model
     - ``field=WLAST beat=7 expected=1 seen=0`` (dma_abort_bank, 6654)
   * - no read overlapping a write waiting for B
     - mz_axi_mem_bfm
     - a D-cache fill sent to the line of a write-back that waits for B
     - mz_tb copy, port to model
     - ``addr=80000040 field=AR expected=after B of write 80000040 seen=read`` (dram_smoke, 2097)
   * - at most four DMA bursts open
     - mz_axi_mem_bfm
     - the next read the DMA model expects, offered while four bursts are open
     - mz_tb copy, port to model
     - ``field=BURSTS_OUTSTANDING expected<=4 seen=5`` (dma_abort_bank, 6641)
   * - no valid during the system reset
     - mz_axi_mem_bfm
     - ARVALID of the cache master held high during the system reset
     - mz_tb copy, port to model
     - ``field=VALID expected=0 seen=1 during system reset`` (boot, 1)
   * - no valid from a master that is not built
     - mz_axi_mem_bfm
     - the DMA model told that its master is not built
     - mz_tb copy, DMA model set-up
     - ``field=VALID expected=0 seen=1 (master not built)`` (dma_abort_bank, 6625)

Running the tests
-----------------

``make test`` runs the suite in ``dv/tests/suite.txt`` and ``make test
TEST=fir64 SEED=3`` one test at one seed. Both call ``dv/run_tests.py``, which
builds the testbench once into ``$BUILD/tb``, assembles each program, runs the
preparation of the test (data images, generated programs), runs the simulation,
runs the NumPy check of the test and prints one line per test and seed. The last
line is ``N passed, N failed``, and the exit code is non-zero when any test
failed.

A test listed in ``dv/tests/known_fail.txt`` still runs. Its failure is
printed as a known issue and does not fail the suite, and the list is printed
at the end of each run. The runner also takes these options:

- ``--list`` prints the suite and the list.
- ``--model`` runs the programs on the standalone model only, which helps while
  a test is written.
- ``--filelist`` names another design file list.

``make test-fewer-channels`` builds the testbench with two DMA channels
(``MZ_VERILATOR_FLAGS=-GBuiltChannels=2``, in ``$BUILD/fewer_channels``) and
runs the suite ``dv/tests/fewer_channels.txt``. Its case
``dma_fewer_channels`` reads CONFIG to make sure of the build, sends OVL_LOAD
while OVL_CH still names channel 7, which must end with BUSY and leave region
1 LOADING, and DMA_ABORT for channels 2 to 8, which must end with BAD_ARG. A
load and commit on channel 1 follow. It runs with assertions on, like every
lockstep build.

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
                                                      same read burst checked byte by byte. Responses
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
``apb read|write ADDR [DATA]``                        one APB transfer, PREADY required within 200 cycles.
                                                      ``expect=V``, ``mask=M`` and ``err=E`` check PRDATA
                                                      and PSLVERR, and ``dump=FILE`` appends the address,
                                                      PRDATA and PSLVERR of a read to FILE
``ap_irq 0|1``                                        checks ap_irq_o
``wait N``                                            idles N cycles
``model_poke ADDR DATA``                              changes one model byte (checker self-test only)
``model_edge_mask MASK``                              keeps the edge inputs in MASK (bit n for source
                                                      16 + n) from the model (checker self-test only)
``dram_fill ADDR LEN``                                random bytes into DRAM and the model
``dram_write ADDR DATA [size=N]``                     one write into DRAM and the model, as another
                                                      master would make it
``dram_compare [full=0]``                             DRAM against the model, all bytes or only those the
                                                      core never stored
``dram_dump ADDR LEN FILE``                           DRAM words written to a file for a check
``axi PORT [ready= valid= latency= latency_min=``     knobs of the cache or dma memory model, in percent
``errors= snapshot= bursts=]``                        and cycles (``snapshot=1`` takes read data at AR)
``axi_error PORT ADDR LEN [resp=R dir=D delay=N``     answers reads, writes or both that touch the range
``count=N]``                                          with R (SLVERR by default, OKAY only delays them by
                                                      N cycles), for N transactions or all
``wait_read PORT ADDR``                               waits until a new read of the line is accepted
``line_reads PORT ADDR N``                            checks that the line was read at least N times
``read_errors PORT ADDR N``                           checks that at least N read beats of the 16-byte
                                                      block were taken with an error response
``dcache_reads N``                                    checks that the D-cache had N fills open at once
``wait_pc ADDR``                                      waits for the next retire record of a bundle at ADDR
``sync_word ADDR``                                    a DTCM word the AP writes while the core polls it,
                                                      whose loads may see each AP write or not
``order_poke ADDR DATA``                              changes the newest value a DRAM byte may take
                                                      (checker self-test only)
``predict_flip ADDR``                                 inverts bit 0 of the byte at ADDR in the next AP
                                                      write predicted there (checker self-test only)
``expect_copy DST SRC LEN``                           the model's bytes at DST (DRAM image for DRAM) against
                                                      SRC
``CMD ... nowait=1`` / ``wait_cmd [expect_err=E]``    starts a command and finishes it later
``DMA_ABORT ch=N during=1``                           sends DMA_ABORT while a command runs and checks that
                                                      REFUSED stays clear
``irq VALUE``                                         drives irq_i
``irq_raise SRC [delay=N] [hold=1]``                  raises line SRC (32 to 63) after N cycles. Without
                                                      ``hold`` the line falls once its handler is entered
``irq_drop SRC``                                      lowers line SRC
``irq_storm count=N gap=G doorbells=M lines=M``       background requests at random gaps up to G, lines
                                                      and doorbells with a message word, each doorbell
                                                      rung only once its last clear has drained
``irq_sweep ADDR source=SRC delays=D count=N``        raises SRC after each retire of ADDR, the delay
                                                      stepping from 0 to D cycles
``irq_mark`` / ``wait_irq [count=N]``                 waits for N entries after the mark, or after the
                                                      command when no mark is set
``wait_idle``                                         waits until no handler runs in the model
``expect_irq count=N``                                checks the number of entries so far
``expect_edges source=S count=N``                     checks the rising inputs of edge source S (16 to 31)
                                                      in ``trace_o.irq`` since the system reset
``latency_case NAME``                                 labels the latency lines that follow
``wait N random=M``                                   idles N plus up to M cycles
``wait_ap_irq``                                       waits for ap_irq_o
``OVL_COMMIT ... irq=SRC irq_delay=N``                raises SRC N cycles after the CMD write
``apb read ADDR model``                               checks DPC, REGDATA or MEM_DATA against the model
``reset debug_busy addr=A data=D``                    a MEM_DATA write to A left in flight when
                                                      dbg_presetn_i falls, then DSTATUS read in the
                                                      first cycle after the reset
``model_irq_lines VALUE``                             tells the model a line value the design does not
                                                      see (checker self-test only)
``reset_at DOMAIN EVENT [random=N offset_random=N]``  the system, core or debug reset timed on an event,
                                                      then the first accesses after it (see "Resets timed
                                                      on events")
``wait_event EVENT``                                  waits for the next transaction of a bus event to start
``perf_section FIRST LAST``                           the first and last bundle of a straight ALU section,
                                                      for the lower bound of counter 4
``expect_perf``                                       waits for the halt and an idle cache master, clears
                                                      PERF_CTRL.EN and checks counters 1, 4, 5, 6 and 8
``perf_poke C N``                                     adds N, which may be negative, to what counter C must
                                                      read (checker self-test only)
``apb ... reset_into=N [reset_cycles=L]``             dbg_presetn_i falls N cycles after the setup cycle
                                                      begins and stays low for L cycles (default 8),
                                                      while the requester holds the transfer open until
                                                      PREADY. A read that ends in PSLVERR is not checked
                                                      against ``expect``
``apb ... reset_after=N [reset_cycles=L]``            dbg_presetn_i falls N cycles after the transfer
                                                      ends and stays low for L cycles
====================================================  ====================================================

Expected responses of a burst follow the interface specification. Writes to a
region that is not LOADING get SLVERR, region 4 past the converted ways and
unmapped space get DECERR, reserved host register offsets get SLVERR, and a
write burst gets its worst beat response. The AP model refuses to send an INCR
burst across a 4 KB boundary, which AXI forbids.

After an OVL_LOAD that returned OK, REGION_STATE may show the region LOADING or
SEALED, because the transfer can end before the read. The script accepts both
until the next OVL_COMMIT of the region.

Tests
-----

=====================  =========================================================  ========
Test                   What it checks                                             Findings
=====================  =========================================================  ========
lockstep_selftest      one model byte is changed, the run must fail on RD_DATA
dram_selftest          one model byte of a stored DRAM word is changed after
                       the clean, the DRAM compare must fail
order_selftest         the newest stored value of a dirty DRAM byte is changed
                       in the order list, the write-back must fail WRITE_ORDER
refused_selftest       a line is declared refused that the reset MPU set lets
                       the program read, the load's fill must fail ARADDR
                       with that line
boot                   reset states, host writes into region 0, OVL_COMMIT,       DR-1
                       SLVERR on the LIVE region, second commit refused, RUN,
                       a DSP-to-AP doorbell with its message and ap_irq_o
host_reset_values      host register values after the system reset
isa_alu                every ALU and immediate form on edge values, fused and
                       zero-extended immediates, dependent chains
isa_mul                all 32x32 multiplies and their latency to a consumer
isa_dmac               DMAC, DMACS and DMUL corners, the 2^47 sum at shifts 0     DR-11,
                       to 63 against NumPy, back-to-back accumulators in both     DR-12
                       slots mixed with DMUL
isa_xsh                funnel shifts, CLS, EXTS, EXTU and chained INS
isa_ldst               every load and store size, linear, modulo and
                       bit-reversed AGs, two AGs in one bundle
isa_ctrl               every branch condition both ways, J, CALL, CALLR, JR, RET
isa_sys                LIH, MTI, MFI, fusion after LIH, MTC and MFC with dropped
                       bits, ISYNC
isa_loop               zero-overhead loops, nested, register counts, zero count
isa_traps              misaligned, unmapped, privilege, illegal bundles of each
                       kind, TRAP codes, BKPT, fetch from a LOADING region and
                       from unmapped space, with RTE back
user_creg              core-local register accesses that trap: supervisor
                       loads and stores at a reserved offset, user word loads
                       and stores at a register and a reserved offset, and a
                       user halfword load. CAUSE and FADDR of each are read
                       back
dr6_store_load         every store size then every load size on the same,         DR-6
                       overlapping and adjacent addresses, in consecutive
                       bundles, one bundle apart and in one bundle
dr7_ag_branch          AG post-modify in bundles with taken and not-taken         DR-7
                       branches, and in the last bundle of a loop body that
                       branches out
dr9_store_offsets      every store size at every offset of a 16-byte row, the     DR-9
                       row read back by the core and the host
bank_conflict          worst host read latency with two core accesses per
                       bundle, against the latency without them plus 12 cycles
dtcm_rmw               host byte writes into words whose other bytes the core     DTCM
                       is storing, every byte checked at the end                  RMW
dram_smoke             stores of every size over 28 KB of DRAM, so D-cache lines  D-cache
                       are evicted dirty and filled again, read back with two
                       loads per bundle through misses and replays
loop_restore           loop A is left mid-body, loop B runs, loop A's registers   loop
                       are restored and its back edge must fetch loop A's code    buffer
creg_store_order       eight DMA starts and eight D2A doorbells, each in slot 2
                       of a bundle whose slot 1 stores the last DTCM word the
                       reader needs, then 32 to 64 bundles that load in slot
                       2, with 0 to 5 DRAM store misses ahead and 0 to 6
                       stores behind. The bursts of the channel and the word
                       the AP reads at ap_irq_o must be the new ones
host_bursts            every burst type, size and length into the DTCM, a
                       LOADING ITCM region and the host registers
host_itcm_offsets      every write size at every offset of a LOADING ITCM row     DR-9
                       from the host, the whole row compared each time, and
                       beat pairs that merge into one row
host_read_b2b          back-to-back read bursts without gaps
host_errors            DECERR, SLVERR on a LIVE region, reserved offsets,
                       partial register lanes, a burst with beats of both
                       responses, command errors
host_backpressure      10% BREADY and RREADY, 70% gaps, then full rate
host_parallel          reads and writes in flight together while a program
                       stores to the DTCM
host_cmd_errors        every argument error of OVL_LOAD, REPART, MPU_COMMIT and
                       DMA_ABORT, REGION_IN_USE and BUSY, a commit of a region
                       already SEALED, a REPART to the current split, overlays
                       on another OVL_CH, a load of no bytes, a core reset
                       before the first RUN, and a CMD refused while a commit
                       waits. The core reads REGION_STATE, ITCM_WAYS and
                       D2A_PENDING after boot
host_id                ID and CONFIG read by the AP and by the core against the   R-8
                       values the interface specification gives for the default
                       build, host and core writes to them ignored, the core
                       loads compared with the model's own values
reset_system           system reset with the core running and traffic in          DR-1
                       flight, a burst in the first cycle after it, boot again
reset_core             core reset with the program storing and traffic in         DR-4
                       flight, an access right after, every retired store found
                       in the DTCM, RUN again
reset_debug            debug reset with an APB transfer offered during it,        debug
                       traffic and the program unaffected                         reset
region4                REPART to three ways, a loop in DRAM through the one       R-5
                       cache way left, code in region 4, a core reset and the
                       same run again
reset_core_dram        core reset 3,000 cycles into a 5,000-bundle program in     DR-4
                       DRAM, larger than the I-cache, then the program again to
                       its end
irq_selftest_entry     line 32 high in the design and low in the model, the
                       run must fail on the illegal entry
irq_selftest_wait      doorbell 0 pending in the model only, the run must fail
                       on the wait bound
irq_selftest_edge      the irq_dma program with channel 0's edges kept from
                       the model, the run must fail at the first entry of
                       source 16 or at the WFI it wakes
irq_selftest_frame     the irq_dma program with IRQ cleared in the model's
                       copy of both descriptors, the run must fail at the
                       first edge of source 16
dma_selftest           the irq_dma program with the DST of descriptor B
                       changed in the model only, the run must fail on the
                       first row of B with SYS_WRITE
host_selftest          one predicted AP byte changed, the run must fail on
                       the row that carries it with SYS_WRITE
sync_selftest          the model's copy of a polled sync word changed, the
                       poll must fail on RD_DATA with the set of legal values
fill_error_selftest    ``dcache_errors`` with a byte of the failing load line
                       changed in the model, the fill error must fail on
                       FILL_ERROR
mpu_switch_selftest    ARG0 and CMD written as plain host registers, the set
                       switch must fail on MPU_SWITCH
irq_wfi                WFI woken by a doorbell with IE set, by irq_i with IE
                       clear and no entry, a WFI that does not wait because a
                       request is pending, CORE_STATUS.WFI, a RETI with no
                       running level that traps ILLEGAL in slot 2
irq_mailbox            both mailbox directions, where the AP rings, the
                       handler reads the message and answers in D2A_MSG and
                       D2A_SET, and the AP checks ap_irq_o and the answer. A
                       doorbell rung again while still pending gives one entry
irq_loops              48 passes over a buffered and a long loop body with
                       LIH and consumers, a line raised 0 to 31 cycles after
                       the pass starts. It fails unless entries landed in a
                       body, a buffered body, the last pass, right after a
                       back edge, right after a LOOP and between an LIH and
                       its consumer
irq_traps              80 passes over two bundles holding TRAP, with a line
                       raised 0 to 19 cycles into the pass. It
                       fails unless an entry landed on a bundle holding TRAP,
                       which must then trap after RETI
irq_latency            latency from irq_i, or from the accepted doorbell          DR-5
                       write, to the first handler bundle issuing, per case:
                       idle, doorbell, DMAC chain, load replay, stores with
                       host traffic on the banks, preemption at all 28 level
                       pairs, WFI, each host command running (OVL_COMMIT,
                       OVL_LOAD, its DMA transfer under the commit that waits
                       for it, REPART, MPU_COMMIT, DMA_ABORT), a DRAM load
                       miss out, a handler whose first bundle stores to the
                       DTCM behind a stream of DRAM store misses, and a DMA
                       ping-pong chain streaming frames into the DTCM. It
                       fails above 16 cycles, when a command case has no
                       request inside the command's window, or when the
                       chain did not complete four frames and end ABORTED
irq_random             the random programs with eight sources at shuffled
                       priorities, handlers that save their state on a stack
                       and use a loop, an AG and LIH before RETI, software
                       interrupts and priority rewrites, under a storm of
                       lines and doorbells
irq_core_reset         core reset during a storm with nested handlers, RUN
                       again
irq_nest8              eight software sources at the eight priorities, each
                       handler raising the next more urgent one, so eight
                       levels run at once. IRQ_ACTIVE logged at every entry
                       and ILEVEL in the deepest handler are read back, and
                       before that the core sets and clears source 28 through
                       IRQ_SET0 and IRQ_PENDING0
irq_dma                ping-pong frames on channel 0 run by its interrupt, whose
                       handler releases the channel, sums the frame and moves
                       the descriptor on, then the sums written to DRAM by
                       channel 1 with IRQ and LAST, whose handler clears DONE
                       and FRAME in the bundle before RETI. Eight edges of
                       source 16, one of 17, sums checked with NumPy
irq_sources            a watchpoint with IRQ on a store, which must raise
                       source 24 without a halt, DCTRL.IRQ twice while
                       running and once while halted,
                       counter 0 wrapping twice with PERF_IRQ_EN set, two
                       store-miss fills that fail, and OVL_LOAD, OVL_COMMIT,
                       REPART, MPU_COMMIT and a refused REPART ending while
                       the program runs. Each source's edges and the
                       handlers' counts are checked, and the doorbell that
                       ends the program is cleared right before RETI
irq_pending_poll       IRQ_PENDING0 loaded in a loop with IE clear while
                       DCTRL.IRQ writes and MPU_COMMIT and REPART ends raise
                       sources 24 and 27, each load compared with the model,
                       the program clearing both with W1C on every edge of 24
irq_reti               RETI with no running level (ILLEGAL, slot 2), in user
                       mode (PRIVILEGE) and behind a slot 1 load fault, with
                       CAUSE and FADDR checked by the AP, then source 28
                       raised three times by the program, its handler raising
                       it again and clearing it right before RETI, three
                       entries and the command-ended source pending from boot
mpu_faults             set 1 written by the core, MPU_COMMIT while a loop
                       runs from its buffer in a granule the new set cannot
                       execute, overlapping regions, store faults in slot 1
                       and slot 2 as supervisor, user loads, stores and
                       fetches, an AG access refused with its INDEX kept, a
                       fused constant from an earlier LIH and from one in
                       the faulting bundle, and host writes to both sets.
                       ``check.py`` compares the trap log with the traps
                       that the MPU rules give
mpu_random             15 random regions of set 1 over a 2 KB window, some
                       empty or disabled, committed by the AP, then a load or
                       store at both ends of every granule as supervisor and
                       as user, each resumed after its trap
mpu_nomatch            set 1 committed with every region disabled, so no region
                       matches. Supervisor loads and stores go on, and the
                       first user bundle traps FETCH_MPU
mpu_core_reset         MPU_COMMIT set=1 written 0 to 38 cycles after a RESET      R-12
                       write that cleans dirty lines, and 124 to 140 cycles
                       after one to a held core, which lands it in the
                       quiesce, in the reset and in the cycles around the
                       reset's end. STATUS must read 1 after every sequence,
                       and the program's load of it is compared in lockstep
mpu_bus_load           user loads that set 1 refuses on 1 KB of DRAM that no
                       access has brought into the D-cache: in slot 1, in
                       slot 2 alone and behind a DTCM load, beside an allowed
                       DRAM miss in slot 2 and behind one in slot 1, in both
                       slots, a refused store, and a refused load after the
                       allowed lines have filled. The 1 KB is declared
                       refused, and ``check.py`` compares the trap log with
                       the traps that the MPU rule gives
mpu_bus_fetch          user JR and CALLR into 1 KB of DRAM that set 1 does not
                       let user code execute and that the I-cache does not
                       hold, then a JR that EX1 takes in a bundle that traps
                       LOAD_MPU in slot 1, so its refused target is fetched on
                       a wrong path and trained into the BTB, and the same JR
                       to an allowed target, predicted into the refused line.
                       The 1 KB is declared refused, and ``check.py``
                       compares the trap log with the traps that the MPU rule
                       gives
mpu_bus_prefetch       user code in DRAM that ends on the last word below 1 KB    R-16
                       that set 1 refuses to user code, in four lines run
                       straight below one range and in one line entered cold
                       below another, and two lines of supervisor code below a
                       range refused to every access. Each run jumps back to the
                       ITCM, so fetch runs on into the refused line, and the
                       demand miss or first prefetched hit of the last line asks
                       for a prefetch of it. The three ranges are declared
                       refused, and the prefetch counter must read at least 1
debug_halt             halt and two steps of a running loop, DSTATUS, HALTED
                       in CORE_STATUS, data, immediate and control register
                       reads and writes with their dropped bits, reserved and
                       read-only registers refused, TCM write and read over
                       APB with MEM_ADDR increment, an unmapped MEM_ADDR,
                       resume, all in lockstep
debug_break            a breakpoint taken before its bundle on two passes, a
                       write watchpoint that halts after the store commits,
                       counters held while halted, a counter wrap and its
                       overflow bit, all in lockstep
debug_session          halt, registers and DPC read against the model,
                       debugger writes followed by the model, a refused
                       write of ILEVEL, three steps, a breakpoint hit on two
                       passes, a load watchpoint, TCM writes and reads, BKPT
                       with BKPT_EN, all in lockstep
debug_wfi              a halt ends a WFI wait, DPC and CORE_STATUS while
                       halted, and RESUME goes on after the WFI
debug_reset_halted     debug reset with the core halted, AP traffic on and a
                       MEM_DATA write in flight, DSTATUS read in the first
                       cycle after. The word must hold its old or its new
                       value and the window must match the model
debug_reset_step       a debug reset 0 to 3 cycles after a STEP write, held for
                       1 to 4 cycles, each pair once from a halt at a random
                       bundle. The core must run on with no RESUME, DSTATUS
                       and CORE_STATUS must show it not halted, and the loop
                       must keep retiring. Seeds 1 to 3
debug_reset_mem_data   MEM_DATA transfers held open while the debug reset
                       falls 1 to 3 cycles into them for 2 to 7 cycles. Each
                       write to 0x0010_5000 must land once with no PSLVERR and
                       leave DSTATUS.MEM_ERR clear, with region 0 LOADING and
                       LIVE, and no other TCM byte may change. Each read must
                       return its own word or PSLVERR
debug_step_dram_load   a STEP of a bundle whose load misses in the D-cache
                       (400 cycles of latency), reached by steps from the loop
                       head and by a halt taken while the load waits for its
                       fill. The step must retire the load and DPC must move
                       past it
debug_break_replay     a breakpoint on a bundle whose load misses in the D-cache
                       (400 cycles of latency), left once by RESUME and once by
                       STEP. The load is pointed at a new line while halted, so
                       its fill follows the halt and the bundle is replayed.
                       The bundle must retire once and not stop again on its
                       own breakpoint. RESUME must run on to a breakpoint two
                       bundles on and STEP must halt with cause step after the
                       bundle, with counters 1 and 6, the loaded word and the
                       address register checked. Seeds 1 to 3
debug_dpc              a halted spin loop left by a debugger write of DPC, the
                       program must go on at the new PC. REGDATA refused while
                       the core runs, a reserved APB offset, MEM_DATA outside
                       both TCMs and a host read of a reserved MPU offset
debug_watch_read       read watchpoints on one DTCM word (full mask) and one
                       16-byte DRAM block. Stores to them, loads of the bytes
                       and words around them and a bundle that traps with a
                       load of the word must not halt. Loads in slot 1 and
                       slot 2, a pair load, an AG load, a load behind a bank
                       conflict and a DRAM load that misses first must each
                       halt once, with DSTATUS.CAUSE 4 and DPC at the next
                       bundle. Six halts in all
debug_stalls           counters 2 (operand waits) and 3 (EX2 held by the LSU)
                       over a straight ITCM program of load, MUL, MFC, DMAC
                       and DMUL results used one or two bundles later, DMAC
                       accumulator chains, and load pairs on one DTCM bank and
                       on two. ``check.py`` writes the program and the expected
                       counts (48 and 12) with the rule behind them, and
                       counter 7 must show the one trap
debug_perf_miss        six DRAM data lines and eight new DRAM code lines run      R-9
                       straight. The D-cache demand counter must read 6, the
                       I-cache demand and prefetch counters at least 1 each and
                       8 to 10 together
debug_perf_events      a straight ALU section in new DRAM code lines, then
                       loads and stores on DRAM data lines, stopped by a
                       breakpoint on the trap vector. Counters 1, 5, 6 and 8
                       must equal the committed records and the reads on the
                       cache master by ARID, and counter 4 must lie within
                       its bounds
straight               2,000 random bundles of every slot pattern, crossing
                       blocks and lines, fails on any cycle of the window
                       beyond one per bundle
branch_cost            three-bundle loop closed by a taken branch whose target
                       crosses a block, fails when any predicted taken branch
                       costs more than one cycle, counted from its retire to
                       that of the next branch, or when the first timed pass
                       loses a cycle
straight_dram          the straight kernel placed in DRAM and run twice, the
                       second pass timed from a warm I-cache against the cycle
                       count of straight
branch_cost_dram       the branch_cost loop placed in DRAM at the same block
                       offset, timed after two passes against the bound of
                       branch_cost
call_return            calls from two sites into one function, fails when a
                       predicted call or return costs more than one cycle
loop_cost              nested LOOP0 and LOOP1 bodies of 1 to 6 bundles at every   DR-8
                       start offset, the inner loop set up on every outer pass,
                       fails on any cycle lost at a back edge. Then loops with
                       register counts, with a branch that mispredicts in EX1
                       and with a jump in a buffered body, failing on any cycle
                       lost at a loop exit or at a jump after its first pass.
                       Last, 18 nests with immediate and register counts,
                       bodies of 1 to 4 bundles, with a jump or a branch
                       taken on one pass, shared ends and a handler with a
                       loop nest of its own, three of them in DRAM, each run
                       once per delay of an irq_i pulse, so entries land on
                       every bundle of every pass. An exit whose loop took
                       an entry in its body must retire one cycle after the
                       last pass, and every first, middle and last bundle of
                       a first, middle and last pass needs such an exit.
                       The same holds for a nest in the handler of source
                       28, which the sweep preempts with source 32
loop_counts            register counts of 1023, 1024 and 2000 in short, long
                       and outer loops, and MTC writes of LC0 and LC1 while
                       the loop runs, in mid-body and in the last bundle.
                       Fails on a late exit where no repair is listed
random                 constrained random programs of about 600 bundles with
                       branches, counted backward loops, calls, AGs and traps
fir64                  the FIR kernel, checked against NumPy, fails when the
                       kernel misses its target in cycles or in MACs per cycle
imdct                  a 64-point IMDCT by direct sums with nested loops,
                       checked against NumPy
dram_data              every load and store size on DRAM lines, dirty victims
                       in one set, a 32 KB sweep, a clean and invalidate walk
                       polled to its end, DRAM compared after it and after the
                       core-reset clean
fir64_dram             the FIR kernel on DRAM buffers, run twice with the
                       second pass timed, outputs read from DRAM
imdct_dram             the IMDCT on DRAM buffers, the same way
random_dram            random programs with half of the window accesses and
                       two AG buffers in DRAM, sometimes a generator that
                       misses on every access, DRAM compared after the reset
icache_split           a bundle split over two DRAM lines, the second line        fetch
                       invalidated by the core while its fill is in flight and    side
                       changed in DRAM, the new word must retire
icache_repart          REPART to one way while fills into every way are in        DR-3,
                       flight, region 4 loaded and committed, REPART refused      R-5
                       with the PC in region 4, a core reset, then code in
                       region 4 run again
icache_errors          a failing demand block traps FETCH_BUS precisely once      DR-2
                       and its replay runs, a failing prefetch is dropped and
                       the line fetched again without a trap
icache_error_refetch   a routine in DRAM is held in EX2 behind delayed D-cache    DR-2
                       fills while both demand fills of its line fail on one
                       block, which then traps FETCH_BUS. The call after the
                       handler and 600 idle cycles must read the line again
                       and run without a second trap
ovl_commit_stale       a routine in DRAM runs through the I-cache, is rewritten   R-11
                       in DRAM, and its first bundle waits in decode behind a
                       3,000-cycle load miss while OVL_COMMIT invalidates its
                       line. The new word must retire
ic_inv_stale           a routine in DRAM starts a core range invalidate of its    R-11
                       own lines, its BUSY load waits 1,000 cycles behind
                       DRAM store misses, and it runs on from the range
                       without ISYNC after BUSY reads 0. The new word of its
                       last bundle must retire
ic_inv_refetch         a routine in DRAM is rewritten by the core through the     R-11
                       D-cache and cleaned, then called again from its old
                       line. It starts a core range invalidate, and its BUSY
                       load waits behind DRAM store misses while the next two
                       bundles, both rewritten, sit in EX1 and decode. The
                       first of them reads BUSY 0, and both must retire new
                       without ISYNC
loop_overlay           a 7-word loop body in DRAM runs from its loop buffer and   R-2
                       spins on a DTCM flag in its second pass while the AP
                       rewrites one bundle of it in DRAM and sends OVL_LOAD and
                       OVL_COMMIT over its range. The new word must retire in
                       the later passes. The AP then replaces the bundle again
                       and commits while the core waits in region 0, and the
                       loop, set up again at the same start, must run the third
                       version
dcache_errors          a failing load fill traps LOAD_BUS once, a failing         DR-2,
                       store-miss fill and write-back show in DC_ERR with         R-4
                       their line, then four fills open at once
dcache_walk            a CLEAN walk written while the store-miss fills of its     R-1
                       lines are out, DRAM compared as soon as BUSY falls
dcache_r1              a DRAM load misses, and while its fill is out the AXI      R-1
                       memory (four rounds) or a DMA write (one round) changes
                       the line and the interrupt arrives, in the cycle the
                       fill is accepted or up to 20 cycles apart.
                       The handler invalidates the line, waits for BUSY to
                       fall and reads it, and must read the new data, as must
                       the replayed load. Fills return the data of the AR
                       cycle, and every entry must come before the fill can
                       return
dcache_reset           core reset with dirty lines, store misses and a load       DR-4
                       miss in flight, DRAM compared, run and reset again
dcache_store_columns   loops of hit stores of every size whose bundles and the    R-18
                       next ones load the same 32-bit columns, at the stored
                       address and at other rows. Then four rounds of two hit
                       stores on columns 0 and 1 with a DTCM flag behind them,
                       and a load of those columns in every bundle after them
                       for 1,500 cycles. The AP reads the flag 300 cycles into
                       the loop and must find it drained, which needs both
                       stores taken. Copies of the RTL that grant a hit store
                       beside a load on its columns, or never let a refused
                       hit store go ahead of the loads, fail it at seed 1
                       (RD_DATA at cycle 887, the first flag at cycle 7,184)
dcache_store_merge     40 rounds of store misses to one to six new lines,
                       several to a line, some behind a load miss of the line
                       and some to three lines of one set, each address read
                       back at once with every load size while the fills are
                       out (latency 40 to 160 cycles). Copies whose fill beats
                       overwrite the store bytes of the line buffer, or that
                       let a store join an MSHR while it installs, fail it at
                       seed 1 (RD_DATA at cycles 1,447 and 1,812)
dcache_store_walk      CLEAN, CLEAN_INVALIDATE and INVALIDATE walks over 9 to     R-1
                       128 lines, with stores and loads in the walked sets,
                       inside and outside the range, while the walk runs and
                       in every DC_STATUS poll, and a walk written while the
                       store-miss fills of its range are out. In two rounds a
                       CLEAN_INVALIDATE walk over 128 clean lines meets a
                       stream of hit stores that moves through the sets at
                       half its pace. INVALIDATE covers only lines the
                       program never stores. Copies that grant a hit store
                       while the walk decides its set, or give a store miss
                       in the range of a running walk an MSHR, pass it (seeds
                       1 to 6 and 1 to 4)
dcache_store_bytes     back-to-back stores of every size and offset to both       DR-9
                       halves of a row, partial stores in a row on one
                       column and two stores of one bundle on one column, on
                       resident and on new lines, then DRAM stores past the
                       six entries they may hold, beside DTCM stores. Copies
                       that grant a store in the write cycle of a
                       read-modify-write, or while a line is installed, fail
                       it at seed 1 (RD_DATA at cycles 931 and 1,112)
dcache_store_random    random mixes of stores and loads on three lines in
                       each of six sets, mostly on the columns of the last
                       stores, with short loops and CLEAN or CLEAN_INVALIDATE
                       walks polled to their end. The copies above that fail
                       other tests fail it at seed 1 too, except the one
                       whose refused hit store never goes ahead
dma_pingpong           eight 1,920-byte frames from DRAM into two DTCM
                       buffers by linked descriptors with FRAME and WAIT,
                       each frame summed, the channel aborted in WAIT
dma_overlay            an overlay first run from DRAM, then replaced in DRAM,     DR-1
                       an OVL_LOAD failing half way and its commit failing
                       with TRANSFER, a second load and commit, then the
                       region and the DRAM image must both run the new code
dma_abort_commit       DMA_ABORT during a waiting OVL_COMMIT ends it ABORTED,     DR-1,
                       the channel loads the region again, REPART refused         DR-3
                       while a transfer into region 4 is open
dma_abort_bank         channel 0 aborted while channel 1 bursts to the same
                       banks and channel 2 writes to DRAM, the landed prefix
                       of channel 0 matches BYTES, the rest unchanged
dma_errors             one channel started on a descriptor outside the DTCM, a
                       misaligned SRC, DTCM to DTCM, a second row below
                       0x8000_0000, no rows, a LIVE ITCM region or region 4
                       without ways as destination, and a DRAM write answered
                       SLVERR. STATUS and COUNT of each are read back against
                       the error codes
dma_desc_checks        read and write descriptors whose later DRAM rows fall
                       below 0x8000_0000 or wrap past 0xFFFF_FFFF, whose last
                       row ends past 0xFFFF_FFFF, whose stride of -0x8000 or
                       0x7FF0 takes row 255 or 65,534 out of DRAM, and ones
                       with NEXT bits 4:0 set and LAST clear, empty ones
                       included, must end with ERR 1 before any burst. Rows
                       that reach exactly the DRAM base or 0xFFFF_FFFF, also
                       with the extreme strides, single rows with such
                       strides, LAST descriptors whose NEXT lies outside the
                       DTCM or has bits 4:0 set, and empty descriptors with a
                       misaligned SRC or DST or a bad direction, with LAST or
                       ahead of a legal one, must run. STATUS, COUNT, BYTES
                       and DESC of each are read back
host_dma_view          the AP aborts one of three channels and reads DMA_STATUS   R-7
                       and DMA_BYTES of all eight. BYTES of the aborted channel
                       must equal the landed prefix found in the DTCM, a channel
                       waiting on FRAME reads BUSY, FRAME and no bytes, and a
                       running one a busy prefix. After an OVL_LOAD whose read
                       fails at 4 KB the overlay channel reads ERROR READ and
                       the prefix found in the region
overlay_playback       a playback kernel on ping-pong DMA frames, run alone and   DR-1
                       again with a 32 KB OVL_LOAD and OVL_COMMIT into region 2,
                       fails above 5 % slowdown or on differing checksums
=====================  =========================================================  ========

The Findings column refers to the table of Design review. DTCM RMW, loop
buffer and debug reset are the later cases on read-modify-write atomicity, loop
buffers restored by software and the assertion of the debug reset.
``reset_debug`` shows only what RTL simulation can show of the last one,
because a reset edge just before a clock edge with a request in flight needs
gate-level timing.

The random programs keep r0 to r23 for data and reserve r24 to r31 for the DTCM
window base, a zero, the trap resume address, a loop count and the copies of
the handler. Each faulting bundle is preceded by a move of its resume point into
r26, and the handler writes it into EPC before RTE, so a program runs through
any number of traps.

The interrupt programs (``mzgen.py irq``) add r30 as a frame pointer into a
DTCM stack. Each handler lowers it by a 64-byte frame before it saves r28,
r29, i3, loop 0 and AG4, so a handler preempted before its first store loses
nothing. Handlers may clobber r0 to r23, which only changes the data the main
program works on. A handler raises only software sources more urgent than its
own source in the first priority map of the generator, so software interrupts
cannot chase each other for ever after a priority rewrite. In the programs of
random_edges and reset_edges_core (``mzgen.py mixed_edges``) the handler of
source 16 raises none at all. Channel 0 delivers a frame about every 260 cycles
until the program aborts it, and the frame handler together with a raised
handler can take longer than that, so the core would never return to the main
program.

Mixed programs and resets
~~~~~~~~~~~~~~~~~~~~~~~~~

The mixed programs (``mzgen.py mixed``) are interrupt programs whose main code
is split in two. The first half runs from ITCM region 0 and jumps to the second
half at 0x8001_0000, which runs from DRAM through the I-cache. Leaf functions
are placed in either memory at random and called through ``callr``, because the
other memory is out of branch reach. Half of the window accesses, and the word
and pair address generators, go to DRAM through the D-cache. The DRAM window
base is held in r22, because r30 is the frame pointer and r31 the link
register. Wide results therefore go only to r20 and r21.

Before the first block the program starts DMA channel 0 on two descriptors that
name each other, without WAIT or LAST. The channel copies 1,920-byte frames
from 0x8020_0000 into DTCM buffers at 0x0011_1000 and 0x0011_2000 as three rows
of 640 bytes until the program aborts it at the end. The program does not read
those buffers. It then clears STATUS.IE, so no handler writes memory after the
final ``trap 31``.

=====================  =====================================================
Test                   What it checks
=====================  =====================================================
random_mixed           a mixed program in lockstep under an interrupt storm
                       and AP traffic, while the AP loads and commits
                       regions 2 and 4, switches the MPU to set 1 and back,
                       converts two I-cache ways and returns them, aborts the
                       overlay channel during a waiting OVL_COMMIT and aborts
                       an idle channel. At the end DRAM, the program's DTCM
                       and the DMA buffers are compared with the model, and
                       the buffers and regions 2 and 4 with their DRAM
                       sources
reset_mixed_system     the system reset 500 to 2,500 cycles after an
                       OVL_LOAD into region 2, with set 1 active, one way
                       converted and the same traffic. A burst is offered in
                       the first cycle after it, REGION_STATE, ITCM_WAYS,
                       OVL_CH, MPU_STATUS, CORE_STATUS, A2D_PENDING and
                       DSTATUS must read their reset values, and a second
                       boot runs to its end and is checked as in random_mixed
random_edges           random_mixed with channel 0 descriptors that set IRQ,
                       a handler that clears FRAME for source 16 and one for
                       the command-ended source 27. Both sources must rise,
                       and neither may be entered more often than it rose.
                       The priority rule promises an entry only while a
                       source is the most urgent takeable request, which the
                       checker's wait bound enforces, so a low-priority
                       source may go unentered under the storm
random_mpu             a mixed program (``mzgen.py mixed_mpu``) that writes a
                       set 1 refusing loads, stores or both on granules of a
                       DTCM and a DRAM probe page, and execution of two
                       guarded code areas (ITCM and DRAM). The program rings
                       a doorbell to the AP 16 times, and the AP answers each
                       ring with the next switch (set 1, then set 0) after a
                       random wait of up to 300 cycles, under a storm. Probe
                       bundles put a fused constant beside the access, refuse
                       slot 1, slot 2 or both, and use AG5. Guarded calls spin
                       a counted loop, so a switch can land inside them. Once
                       set 1 is active a loop runs a refused probe 16 times
                       while source 32 is swept over every pass. Every bundle
                       that may fault has its resume point set before it, and
                       the test fails unless some MPU fault was taken.
                       Set 1 also refuses every access to a 1 KB page at
                       0x8006_0000. When the program reads set 1 active right
                       before its second ring, it points region 1 of the
                       inactive set 0 at the page with no permission. Probes
                       into the page (loads and stores in slot 1, slot 2 or
                       both, beside an allowed load of the DRAM window, and
                       calls) run only after they read that region back, so
                       whichever set is active refuses them. The generator
                       declares the lines that both sets refuse, and the test
                       fails unless a probe trapped on one of them
reset_mixed_core       the core reset at the same point, MPU_STATUS read in
                       the first cycle after it, region states, the way map
                       and OVL_CH kept, the overlay transfer and the DMA chain
                       carried on through it, DRAM and DTCM compared, then
                       RUN again to the end
reset_edges_core       reset_mixed_core with the random_edges program, so
                       channel 0 frames and command ends meet the core reset
reset_system_events    a system reset timed on each event of "Resets timed on
                       events", each followed by its checks and a new boot
reset_core_events      a core reset timed on each event but ap_write, each
                       followed by its checks and RUN again
reset_debug_events     a debug reset timed on each event, with the program
                       running on to its end
reset_mixed_debug      the debug reset with a breakpoint and the counters
                       enabled, both read back at their reset values, the
                       core and region states unaffected, then a second
                       debug reset with a MEM_DATA write in flight, and the
                       run to its end checked as in random_mixed
=====================  =====================================================

Resets timed on events
~~~~~~~~~~~~~~~~~~~~~~

The tests above reset after a random wait. ``reset_system_events``,
``reset_core_events`` and ``reset_debug_events`` time each reset on an event
that the testbench sees at the ports instead, one event after the other in one
run. They run mixed programs with a second channel (``mzgen.py
mixed_dma_out``). Channel 1 streams two 1,920-byte DTCM frames at 0x0011_4000
and 0x0011_4800 to DRAM at 0x8030_0000 until the program aborts it, so write
bursts are open on the DMA master as well as reads. ``reset_debug_events`` runs
a program of 900 blocks, because the debug resets do not restart it.

A monitor in the testbench counts the open transactions at the ports at each
falling edge. These are the events:

===============  ================================================================
Event            Open while
===============  ================================================================
icache_fill      an AR of ID 0 to 7 was accepted on the cache master and its last
                 R beat was not
dcache_fill      the same for a D-cache read (ID 8 and up)
dma_read         an AR was accepted on the DMA master and its last R beat was not
dma_write        an AW was accepted on the DMA master and its B was not
ap_write         a W beat of an AP burst was accepted and the last one was not
ap_read          an R beat of an AP burst was taken and the last one was not
xfer_wait        OVL_COMMIT is written and its end not yet seen by the AP, and a
                 read burst of the overlay channel (OVL_CH, 7) is open
abort_wait       DMA_ABORT is written and its end not yet seen, and a burst of its
                 channel that was accepted before the CMD write's response is open
repart_wait      REPART is written and its end not yet seen, and an I-cache fill
                 that was accepted before the CMD write's response is open
command          a command is written and its end not yet seen, 0 to 8 cycles after
                 the CMD write's response (0 to 4 for MPU_COMMIT)
===============  ================================================================

A bus event is caught when a transaction starts and must still be open after a
random delay of up to 20 cycles, and xfer_wait the same way at the start of a
read of the overlay channel, with up to 60 cycles. The other events are waited
for as levels. DMA_ABORT is written just after a read of the overlay channel
starts. The system and debug resets fall in the cycle in which the event is
open, and each counts the cover point ``reset_<domain>_at_<event>``.

A core reset is the write of CORE_CTRL.RESET by the AP, sent with no gaps. The
write can wait behind a background AP write, and the sequence starts only when
the register takes it, so a short transaction of the event can end first. The
interface specification promises nothing about the timing of such a
transaction. For a bus event the testbench therefore marks the transactions of
the event that are open when the reset is timed, and follows each by its AXI ID
(each ID ends in order). A reset whose marked transactions are still open at
the write's response met the event and counts ``reset_core_at_<event>``. A
command event counts the point when it is still open at the response. A reset
that met nothing is logged and the run goes on. The AP keeps its writes in
order, so the RESET write cannot meet an AP write burst, and the core domain has
no ``ap_write`` point. The memory models answer with 20 to 80 cycles of latency
(60 to 100 for the core resets), and 100 to 200 for the abort case and 150 to
200 for REPART, so the transactions mostly outlast the CMD and RESET writes. For
the AP read burst RREADY is held at 10%.

SealWait, LiveWait, LoadWait and the MPU switch of MPU_COMMIT wait for no bus
activity and last a few cycles. The ``command`` event reaches them by its
offset only, after an OVL_LOAD, after an OVL_COMMIT of a region sealed by a load
of no bytes and after an MPU_COMMIT, and the state that the reset met is not
observed. A core reset is not timed on MPU_COMMIT, because the two were not
ordered when these tests were written. They are now ordered (Mailbox
protocol, MPU_COMMIT), and ``mpu_core_reset`` tests that order.

After each reset the testbench offers an APB read of DSTATUS and an AP read of
CORE_STATUS together, and counts ``reset_<domain>_then_access``. They are
offered in the cycle rst_ni rises, three cycles into the debug reset, so that
the APB read waits for its end, and once the core reads held after a core
reset. The expected outcome of each reset comes from the reset domains of the
interface specification and from the model:

- During a system reset the slave holds its readies low, and neither master
  drives a valid in any cycle of the reset. The first accesses are accepted,
  DSTATUS and CORE_STATUS read 0, and CMD_STATUS, REGION_STATE, ITCM_WAYS,
  OVL_CH and MPU_STATUS read their reset values. An AP burst is checked next, and the
  block boots again. The last boot runs to its end, and DRAM, the DTCM, the DMA
  buffers and the channel 1 copy are compared with the model.
- The core-reset sequence waits for all transactions on the cache master, so
  none may be open when CORE_STATUS first reads held. This is checked after
  each core reset of each test, and a timed reset also names a marked fill
  that is still open then. The host, the DMA and the commands go on. A marked
  DMA or AP burst must end within 2,000 cycles of the RESET write's response,
  and its data is checked as for any other burst (the AP reader against the
  shadow, the DMA copies and DRAM against the model at the end). A command
  open at the reset ends with its own result (OK, and ABORTED for the later
  commit of the aborted region), the overlay must match its DRAM source,
  ITCM_WAYS shows the REPART, DRAM is compared after the clean of the reset,
  and RUN starts the program again in lockstep.
- During a debug reset PREADY stays low while the AP read is answered. The
  APB read is answered once the reset ends, and the breakpoint and the counter
  enable read their reset values. The program stays in lockstep, each command
  ends with its own result, and the memories are compared at the end.

A command that is open across a core reset can end inside it, and its edge of
source 27 is then lost with the interrupt state, as the interface
specification allows. The edge check demands no edge for such a command.

The cache check at the core reset was run once against a deliberate fault in a
scratch copy of the RTL, which was not committed. The copy of mz_host_seq left
Quiesce without waiting for ``core_idle_i``, and its assertion
``core_reset_after_idle`` was commented out so that the testbench check had to
catch it. ``reset_core_events`` failed at seeds 1 and 2 with ``field=OPEN
expected=none when the core is held seen=2 I-cache reads``, at its first reset.
``reset_core``, whose reset comes after a random wait with the program in the
ITCM, passed.

The checks of the marked transactions were run once against two deliberate
faults at seed 1, each in a scratch copy that was not committed. In the first,
``core_reset`` of the testbench took the core as held at the RESET write's
response and never polled CORE_STATUS. In the second, the script delayed the
next DMA read by 5,000 cycles (``axi_error dma`` with ``resp=OKAY``,
``delay=5000`` and ``count=1``) before ``reset_at core dma_read``. Both runs
failed on the new check first:

====================  =========================================================
Fault                 First failure
====================  =========================================================
no CORE_STATUS poll   cycle 11,321, ``field=RESET_EVENT expected=icache_fill
                      ended when the core is held seen=2 open``
DMA read held back    cycle 14,257, ``field=RESET_EVENT expected=dma_read ended
                      within 2000 cycles of the RESET write's response seen=1
                      open``
====================  =========================================================

``reset_core_events`` then ran once at seeds 101 to 130 and at its suite seeds
1, 2, 3 and 111, with ``dv/run_tests.py --suite`` on a list of those seeds and
``--jobs 2``, on the testbench of commit 0ff56c1. All 33 seeds passed (111 ran
twice, with the same result). At seeds 1 to 3 every core reset met its
event, so each ``reset_core_at_<event>`` point is hit in the suite. At seven
seeds one reset met nothing, because its transaction had ended before the RESET
write was answered:

=============================  ==============================
Seeds                          Event that ended first
=============================  ==============================
101, 102, 108, 112, 118, 126   ``ap_read``
111                            ``dcache_fill`` (cycle 12,358)
=============================  ==============================

On the same build ``reset_system_events`` and ``reset_debug_events`` passed at
seeds 1 to 3, and so did the other tests that use a core reset or a bus event
wait, at their suite seeds (``reset_*``, ``dcache_reset``, ``dcache_errors``,
``irq_core_reset``, ``mpu_core_reset``, ``dram_data``, ``random_dram``,
``random_mixed``, ``random_mpu``, ``random_edges``, ``region4``,
``icache_repart``, ``host_cmd_errors``, ``overlay_playback``, the DRAM kernels
and the DRAM and order self-tests, 61 runs). ``make test`` and the coverage
report were not run on this build.

Register store order
~~~~~~~~~~~~~~~~~~~~

A register store waits in EX2 until older TCM stores have drained (Memory
microarchitecture, Core-local registers). The only DTCM store that can still be
ahead of it in the store buffer is therefore the slot 1 store of its own bundle,
and the drain rule must keep the register store behind it. ``creg_store_order``
builds each round on such a pair:

- A DMA round stores SRC and DST of a descriptor in slot 1 and START of channel
  0 in slot 2. DESC and the other fields were written by earlier bundles.
- A mailbox round stores a message word into the DTCM in slot 1 and D2A_SET in
  slot 2. The AP waits for ap_irq_o and then reads the word.

After the pair come 32 to 64 bundles with a DTCM load in slot 2. Such a bundle
leaves no port for a drain, so the slot 1 store stays in the buffer while they
run. Every round overwrites a word that already holds another valid value (an
old source and target, an old message). If the register store left the buffer
first, the channel would fetch the old descriptor and send its first burst to
the old source, which the DMA model fails with ``field=AR``, because it reads
the descriptor from the model at the retire of START. The AP would read the
old message, and ``compare`` fails with ``field=MEM``. Just ahead of the pair,
0 to 5 DRAM stores to new lines enter the buffer, and 0 to 6 younger stores
follow it, to vary the fill of the buffer around the pair. The testbench does
not see the buffer, so the depth that each pair reached is not measured. Each
seed shuffles the rounds and uses every number of DRAM stores from 0 to 5 for
each kind. The test runs at seeds 1 to 4.

We checked in a scratch copy of the test that the old value is what a reader
started at the commit of the register store sees. There the AP read the word
at the retire of each ring and START bundle, instead of waiting for ap_irq_o.
At seed 1 all 16 reads returned the old value, and 14 of them still did 16
cycles later. With ``compare`` in place of the read, the copy failed at its
first round with ``addr=00110201 field=MEM expected=00 seen=08`` (SRC
0x8040_0000 stored, 0x8040_0800 still in the DTCM). That the DMA model catches
a descriptor that differs from the model is shown by ``dma_selftest``.

Performance counter events
~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench follows PERF_CTRL through its own APB writes and counts events
while EN is set:

=======  ===================================================  ======
Counter  Testbench count                                      Check
=======  ===================================================  ======
1        retire records that are neither entries nor traps,   equal
         each matched with the model
5        AR handshakes on the cache master with ARID 0 to 3   equal
6        AR handshakes on the cache master with ARID 8 to 11  equal
8        AR handshakes on the cache master with ARID 4 to 7   equal
4        cycles without a bundle in DE, see below             bounds
=======  ===================================================  ======

``expect_perf`` waits until DSTATUS reads HALTED and the cache master has been
idle for 100 cycles, clears EN and reads all nine counters. Stores still drain
after the halt, and a D-cache miss can be counted when its MSHR is taken while
its read goes out later, so the counts can only agree where the master is idle
at both edges of the window. The check fails as undecided when a record or a
cache read lies within 4 cycles of a change of EN, and when a counter was
written or a reset came after the last CLEAR.

The specification does not say how many cycles pass between the RUN write and
the first bundle in DE, nor between a redirect or a miss and the next bundle,
so counter 4 is checked against two bounds:

- At most the cycles from the start of the RUN write to the DSTATUS read that
  shows the halt, less the committed bundles, because each of them held DE for
  at least one cycle.
- At least the cycles from the accepted RUN beat to the first record less 8,
  plus the cycles without a record between the first and last bundle of the
  section named by ``perf_section``. The section holds ALU operations only, so
  no bundle waits in DE for an operand or in EX2 for the LSU, and each missing
  record stands for a cycle in which DE was empty.

``debug_perf_events`` runs a section of 160 to 384 words of ALU bundles from
new DRAM lines at a memory latency of 30 to 90 cycles, then 3 to 8 DRAM loads,
a second load of some lines while their fill is out, and four stores, which
can miss as well. A breakpoint on the trap vector stops the core after ``trap
31``. Counter 4 read:

====  =========  ================
Seed  Counter 4  Bounds
====  =========  ================
1     1,172      1,015 to 1,437
2     1,308      1,256 to 1,571
3     1,013      935 to 1,273
====  =========  ================

Each check was run against a deliberate fault in a scratch copy of the script
at seed 1. ``perf_poke`` added 1 to what counters 1, 5 and 8 must read, took 1
from counter 6 and moved both bounds of counter 4 by 1,000 each way. Each copy
failed on its counter, for example with ``field=PERF_CNT[6] expected=5 seen=6``
and ``field=PERF_CNT[4] expected=2015..2437 seen=1172``. Without the wait for
an idle master, the check fails at seed 1 with ``field=PERF_CNT[6] expected=5
seen=6``, because the fill of a store miss leaves the cache master 2 cycles
after EN is cleared, when the design has counted it already.

Kernels
~~~~~~~

The FIR computes four outputs per pass with the 33-step body unrolled. Each
step is two bundles of {DMAC, DMAC, LD64}, one loading the next sample pair and
one the next coefficient pair, where a coefficient table entry holds the pair
for the odd output in its low word and the pair for the even output in its
high word. The NumPy version forms each output from aligned sample pairs, one
DMAC sum with its shift of 15 per pair, as the DMAC definition reads,
and it must also agree with the plain FIR to within one count per pair. The
IMDCT uses a Q15 basis with the same pair rule and is held to the float IMDCT
within the coefficient rounding.

MPU and debug unit tests
~~~~~~~~~~~~~~~~~~~~~~~~

Two unit testbenches check these units against separate models, on random
traffic with fixed seeds.

=============  =====================================================================
Target         What it checks
=============  =====================================================================
test-mpu       mz_mpu and three mz_mpu_check instances against a model that walks
               the regions from 15 down, with overlapping regions in a small
               window, edges of each granule, both privilege levels and all three
               access types every cycle, core and host writes in one cycle,
               writes to the active set dropped, reserved offsets, partial host
               strobes, switches with and without a running core, and the trace
               events. Seeds 1 to 4, 20,000 cycles each
test-debug     the APB side of mz_debug with a TCM responder and a core stand-in,
               with every register against a model, PSLVERR on reserved offsets,
               partial strobes and register access while running, TCM reads and
               writes with random grant and response delays and SLVERR rows,
               MEM_ADDR increment, counters against an independent count, an
               overflow and its interrupt, irq_o in every cycle against the DCTRL
               writes with IRQ set (halted, running, with RESUME, partial strobe)
               and the watchpoint hits of the core stand-in, back to back included,
               and the debug reset falling at 12 offsets into a TCM write (the write
               lands whole or the access was never issued, PREADY stays low, the
               registers read their reset values). A MEM_DATA transfer held open
               while the reset falls from its setup cycle to four cycles later
               must get one answer. A write must land once without PSLVERR unless
               the reset fell in its setup cycle, and a read must return its word
               or PSLVERR. The end of a step sent before a debug reset must not
               set the halt request, and a RESUME written during a step is still
               overridden. Seeds 1 to 3
=============  =====================================================================

Cases that waited for their units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These cases could not run before the caches, the interrupt controller, the
DMA, the MPU and the debug unit were built. Each now runs in ``make test``:

=============================================  ============================================
Case                                           Tests
=============================================  ============================================
interrupt latency from irq_i, two requests of  ``irq_latency``, ``irq_nest8``
rising priority (DR-10), a handler behind
DRAM store misses (DR-5)
an interrupt in the middle of a loop body      ``loop_cost``, ``irq_loops``
the R-1 load miss, foreign write and squash    ``dcache_r1``
errors on data and instruction fills and       ``dcache_errors``, ``icache_errors``,
prefetches (DR-2), maintenance against MSHRs   ``dcache_walk``, test-dcache seeds 2 and 3
still filling, a store-miss fill with SLVERR
an interrupt request while the core is halted  ``irq_sources`` (DCTRL.IRQ while halted)
core reset with DRAM stores buffered and       ``reset_core_dram``, ``dcache_reset``,
fills in flight (DR-4)                         ``reset_core_events``
OVL_LOAD with an AXI error half way and        ``dma_overlay``, ``dma_abort_commit``,
DMA_ABORT during a waiting commit (DR-1), an   ``dma_abort_bank``
abort beside another channel on one bank
REPART with a transfer into region 4 open      ``dma_abort_commit``, ``region4``
(DR-3)
a range invalidate from a program              ``ic_inv_stale``, ``ovl_commit_stale``
MPU_COMMIT at a bundle boundary, a fused       ``mpu_faults``, ``random_mpu``
constant in a bundle with an MPU fault
the debug reset during a debugger write into   ``debug_reset_halted``, ``reset_mixed_debug``,
the DTCM (R-6)                                 ``reset_debug_events``, test-debug
a loop buffer cleared by a range invalidate    ``loop_overlay``, ``mpu_faults``,
and by an MPU set switch (R-2)                 ``loop_restore``
a DRAM store refused beside EX2 loads of its   test-dcache (store pressure phase),
set, taken once it has room (R-17)             dcache_mshr harness task progress
a DRAM store that hits refused for EX1 loads   test-dcache (hit store phase), the
on its columns, taken by the second cycle      assertion ``hit_store_taken_when_free``
with room (R-18)
=============================================  ============================================

Corner cases
~~~~~~~~~~~~

The requirements name five corner cases. Each has a directed test in the suite
and a cover point that the test hits. The hits below come from one run of
``dv/run_tests.py --jobs 2`` with ``loop_cost``, ``dma_abort_bank`` and
``random_mpu`` at seeds 1 and 2 and the other tests at seed 1, and they are
given in the order of the tests and seeds.

==========================================  ==================  ===============================  ==============
Case                                        Tests               Cover point                      Hits
==========================================  ==================  ===============================  ==============
an interrupt on the last bundle of a loop   ``loop_cost``,      ``irq_on_last_bundle``           311, 311, 13
body                                        ``irq_loops``
a bundle split across a missing cache line  ``icache_split``    ``split_bundle_refetched_line``  1
that is invalidated during the fill
a fused constant in a bundle that takes an  ``mpu_faults``,     ``mpu_fault_fused``              2, 37, 40
MPU fault                                   ``random_mpu``
way conversion while a fill to that way is  ``icache_repart``   ``repart_during_icache_fill``    1
in flight
a DMA abort while another channel bursts    ``dma_abort_bank``  ``dma_abort_beside_bank_burst``  1, 1
to the same DTCM bank
==========================================  ==================  ===============================  ==============

The testbench sees the ports only, so ``repart_during_icache_fill`` shows that
an I-cache fill was open across the REPART write, but not which way it was
aimed at. ``icache_repart`` keeps fills of five blocks that share their sets
in flight, so every way takes fills, and we did not check that a fill open at
the write went to way 3.

Cover points
------------

Each run prints its cover points and the runner adds them up in
``$BUILD/tb/cover.txt``. Each point of the table is registered at the start
of a run, so a point no run reached is in the file with a count of 0 and is
printed after the results.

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
irq_doorbell, _line, _internal        an entry from that kind of source
irq_source_N, irq_edge_N              an entry of edge source N, and a rising input of it
irq_nested, irq_depth_N               an entry with a handler already running, and the
                                      depth after it
irq_in_wfi, _in_loop_body,            where an entry lands, in WFI, inside loop 0's body,
_in_buffered_body, _in_last_pass,     a body of 8 words or less, its last pass, right
_after_back_edge, _after_loop_setup,  after a back edge or a LOOP, before a bundle that
_between_lih_and_consumer,            fuses the immediate written just before, or on a
irq_before_trap                       bundle holding TRAP
irq_on_last_bundle                    an entry whose interrupted bundle is the last one
                                      of loop 0's body
trap_fetch_mpu, _load_mpu,            an MPU fault of each kind
_store_mpu
mpu_switch                            a set switch in the trace
mpu_switch_after_core_reset           an MPU_COMMIT written during the core-reset
                                      sequence switched the model after the reset
dbg_halt_request, _bkpt,              a halt after a request or step, a BKPT, a
_watchpoint, dbg_register_write       watchpoint, and a debugger register write
reset_debug_with_write                a debug reset with a MEM_DATA write in flight
mpu_fault_slot_1, _slot_2             a LOAD_MPU or STORE_MPU trap of that slot
mpu_fault_fused                       a LOAD_MPU or STORE_MPU trap of a bundle holding a
                                      fused immediate
mpu_fetch_after_switch                a FETCH_MPU trap on the first record after a set
                                      switch
mpu_fault_after_irq                   an MPU trap on the bundle that the last entry
                                      interrupted, when it runs again
mpu_fault_refused_line                an MPU trap whose FADDR lies in a line that the
                                      test declares refused
reset_<domain>_at_<event>             a system, core or debug reset that met an event of
                                      "Resets timed on events"
reset_<domain>_then_access            the first APB and AP accesses after a timed reset
                                      answered
load_loose_bits_differ                an IRQ_PENDING0 load read a bit of an edge in its
                                      window other than the model
load_choice_other_value               a load of a sync word, of open bytes or of a status
                                      register read a legal value other than the model's
                                      newest
status_load_window                    a load of a cache or DMA status register had more
                                      than one legal value
status_load_exact                     a load of a cache or DMA status register had one
                                      legal value
dcache_fill_error_open_byte           a failed D-cache fill left a stored byte open
sys_write_pair                        two AP beats of one row landed as one write
dma_model_start, _overlay, _abort,    the DMA model started a chain or an overlay load,
_wait_frame                           aborted a running channel, or held a chain for
                                      FRAME
dma_model_read_done, _write_done      a descriptor completed in the model
dma_model_abort_at_end                an abort met a descriptor that had ended in the
                                      model but whose last response was still out, so
                                      the run may end one descriptor short
dma_model_read_error, _write_error,   the model stopped a channel on an error response,
_tcm_error, _bad_descriptor           a refused TCM row or a bad descriptor
dma_abort_beside_bank_burst           a channel reading into the DTCM is aborted while
                                      another channel still has rows to land in a bank
                                      pair (offset[5:4]) of the rows the aborted one has
                                      due
split_bundle_refetched_line           a bundle crosses into a line that the I-cache read
                                      again after a range invalidate or OVL_COMMIT began
                                      while an earlier fill of that line was out
repart_during_icache_fill             a REPART that changes the split, written while an
                                      I-cache fill accepted before its CMD write response
                                      is still open
====================================  ==================================================

Results
-------

The table gives the numbers of ``make test`` with every unit in the top. The
clean-clone run of ``.ci/run`` on commit ea62e86 (240 lockstep runs, all
passing) printed every figure of the table again. The ``straight``,
``branch_cost``, ``fir64``, ``irq_latency`` and ``overlay_playback`` tests
fail when they miss their target. ``dv/tests/known_fail.txt`` is empty.

A register count of 1024 cost nothing at the exits of the 1-bundle and 4-bundle
bodies, because fetch keeps the count less the back edges it predicted before
the count arrived (Fetch microarchitecture, Register counts), and that fits in
ten bits there. The test gives the extra cycles of every exit in its notes.

====================================  ==============================  ============================
Measurement                           Result                          Target
====================================  ==============================  ============================
fir64 kernel, seeds 1 and 2           18,755 cycles, 3.49 MACs        at least 2.5 MACs per
                                      per cycle                       cycle, at most 26,215 cycles
fir64_dram kernel, second pass,       19,424 and 19,296 cycles,       none
seeds 1 and 2                         3.37 and 3.40 MACs per cycle
straight, seeds 1 and 2               1.000 bundles per cycle         1.0
straight_dram, warm I-cache           1.000 bundles per cycle         1.0
branch_cost, after two passes         0.50 extra cycles per taken     at most 1
                                      branch
branch_cost_dram, after two passes    0.50 extra cycles per taken     at most 1
                                      branch
call_return, after two passes         0.00 extra cycles per taken     at most 1
                                      transfer
loop_cost, seeds 1 and 2              0.000 extra cycles per back     no bubble at loop end
                                      edge, 0 at 164 loop exits
loop_cost interrupted nests, seeds    0 extra cycles at 1,785 exits   no bubble at loop end
1 and 2                               after 2,360 entries, every
                                      place and pass covered
loop_counts, seeds 1 and 2            0 extra cycles at every exit    no bubble where no repair
                                      checked, 5 at the exits of      is listed
                                      counts of 1024 and 2000 that
                                      fetch left unknown and after
                                      an MTC in the last bundle
imdct and imdct_dram kernels          2,177 cycles                    none
overlay_playback, seeds 1 and 2       0.73% and 0.92% slowdown        at most 5%
irq_latency, idle, DMAC chain, load   7 cycles in every case          at most 16
replay, stores, 28 preemption pairs,
WFI, every host command, its DMA
transfer, a DRAM load miss, DRAM
store misses (DR-5), a DMA stream
irq_latency, doorbell                 9 cycles from the accepted      at most 16
                                      write
dcache_r1                             new data read in all 5          new data
                                      rounds, entry 7 cycles after
                                      the request
irq_random, seeds 1 to 5              in lockstep, up to 5 levels     in lockstep
                                      deep
mpu_random, seeds 1 to 4              in lockstep                     in lockstep
debug_reset_halted, seeds 1 to 3      the write in flight lands       old or new value
                                      whole or not at all
random_mixed, seeds 1 to 5            in lockstep, every memory       in lockstep
                                      check equal
irq_dma                               8 edges and entries of source   one per descriptor with IRQ
                                      16, 1 of 17, sums equal NumPy
irq_sources                           4, 2, 2 and 8 edges and         one per event caused
                                      entries of sources 24 to 27
irq_reti                              ILLEGAL and PRIVILEGE in slot   as the instruction set
                                      2, LOAD_UNMAPPED in slot 1, 5   specifies
                                      entries, 28 entered once while
                                      29 returned
random_edges, seeds 1 to 8, 105 and   in lockstep, source 16 rose 9,  in lockstep, both sources
112                                   64, 45, 5, 1, 98, 29, 110, 41   rise, no more entries than
                                      and 83 times and was entered    rises
                                      8, 64, 45, 5, 0, 98, 28, 110,
                                      41 and 83 times, source 27
                                      rose 12 times in each and was
                                      entered 2, 7, 7, 3, 2, 2, 2,
                                      9, 2 and 6 times
reset_edges_core, seeds 1, 3 and 4    in lockstep, DRAM and DTCM      in lockstep
                                      equal after both core resets
random_mpu, seeds 1 to 6              in lockstep, 46, 40, 46, 33,    in lockstep, an MPU fault
                                      40 and 30 MPU faults (7 to 12   taken
                                      on fetch, 0 to 27 on loads, 2
                                      to 23 on stores), 5 fetch
                                      faults right after a switch
                                      over seeds 1, 3 and 5, 1 or 2
                                      faults after an entry in each
debug_watch_read                      6 halts, DSTATUS.CAUSE 4 and    one halt per load of a
                                      DPC at the next bundle each     watched address, none
                                                                      otherwise
debug_stalls                          48 operand-wait cycles, 12      the counts that follow
                                      EX2 hold cycles, 1 trap         from the program
reset_system_events,                  every reset met its event, the  every event met, the
reset_core_events and                 checks after each reset held,   outcome of the interface
reset_debug_events, seeds 1 to 8      in lockstep, memories equal     specification
====================================  ==============================  ============================

The latency test takes the issue cycle as the cycle of the handler's first
record less four (EX1, EX2, EX3 and the trace register), because the trace
carries no issue time. The idle figure equals the stage count given in
Interrupt controller, Latency. In each command case the request is raised 0 to
6 cycles after the CMD write, and for the transfer 60 to 400 cycles into the
commit that waits for it. The load-miss requests are raised in the cycle a
missing load's fill is accepted on the cache port, and the DR-5 requests in the
cycle a store-miss fill is accepted while a loop of DRAM store misses runs at
the rate four MSHRs allow. ``dcache_r1`` fails with RD_DATA when the handler's
invalidate is left out.

``loop_overlay`` passed at seed 1. A scratch copy of its script without the
first OVL_LOAD and OVL_COMMIT, which was not committed, failed at cycle 757
with ``pc=8040001c field=WORD[0] expected=10500022 seen=10500011``, so the old
bundle of the body retires when nothing drops it.

Seeds 6 to 25 of ``random_mixed`` and ``reset_mixed_core`` also ran once
each. Before the loop checkpoint repair the loop predictor assertion stopped
``random_mixed`` at seeds 2, 11 and 19 and ``reset_mixed_core`` at seed 11,
because a block that F2 dropped restored a loop's count without its known
bit. After the repair seeds 2, 11 and 19 of ``random_mixed`` pass.

The edge-source rows come from runs of ``dv/run_tests.py`` after the debug and
sequencer sources, the watchpoint interrupt, the RETI trap and the RETI store
order were merged. On that build ``dv/run_tests.py`` with the whole suite
passed all tests at all seeds it lists (127 runs), with the edges followed,
the source checks on and all cover points hit, and ``make test-model`` passed.
``reset_edges_core`` was added afterwards and passed at its three seeds.
``irq_pending_poll`` was added last and failed at seeds 1 to 3, because a
load of IRQ_PENDING0 in the record right after an edge read the bit as clear,
while the trace timing then specified that it would read it set. The load reads
the register before its bundle commits, so the interface specification now
leaves the bit open for a load in the three records after an edge. The
checker accepts either value of that bit in such a load and compares the rest
of the word.

The rows of ``random_mpu``, ``debug_watch_read`` and ``debug_stalls`` come from
runs of ``dv/run_tests.py`` over those tests, ``random_mixed``, ``irq_random``,
the MPU tests and the debug tests, with ``--jobs 2``, and all runs of the tests
as committed passed. The whole suite and ``make coverage`` were not run on that
build. Seeds 7 to 12 of ``random_mpu`` also ran once each and passed.

Seeds 4 to 9 of ``random_edges`` also ran once each when the test still asked
for an entry of each source. All kept lockstep, but at seed 5 source 16
was not entered. Its one edge came while more urgent handlers of the storm
ran, and at each later edge of source 27 a handler of level 0 to 5 was
running, up to the end of the program. The priority rule gives such a source no
entry, so the test now asks only for the rises and for no more entries than
rises, and the suite runs seeds 1 to 8.

The random tests and the tests that reset under traffic also ran once at seeds
beyond the suite, two runs at a time on one build of the testbench. Each run
went through ``run_one`` of ``dv/run_tests.py``, which is what ``python3
dv/run_tests.py --test <name> --seed <n>`` calls, from a script outside the
tree. No run showed a fault of the design, and every failure was one of the
tests:

=====================  ===========  ==========================================
Test                   Seeds        Result
=====================  ===========  ==========================================
random, random_dram,   101 to 130   all passed
mpu_random,
irq_random,
random_mixed,
random_mpu
random_edges           101 to 130   28 passed, 105 and 112 ran into the
                                    300 s limit of the runner
reset_mixed_system,    101 to 130   all passed
reset_mixed_core,
reset_mixed_debug,
reset_debug_events,
irq_core_reset,
debug_reset_halted
reset_system_events    101 to 115   all passed
dcache_reset           101 to 129   all passed
irq_pending_poll,      101          all passed
reset_core_dram,
reset_system,
reset_core,
reset_debug
reset_edges_core       101 to 130   28 passed, 102 and 124 failed on
                                    ``field=IRQ16 expected=no edge``
reset_core_events      101 to 130   23 passed, 111, 113, 115, 121, 123, 126
                                    and 129 failed on ``field=RESET_EVENT
                                    expected=ap_read open``
=====================  ===========  ==========================================

- random_edges at seeds 105 and 112 kept lockstep, but from cycle 23,978 and
  9,949 the core ran handlers only. Each channel 0 frame entered the handler
  of source 16, which raised source 28, and the two handlers together took
  longer than the 256 to 280 cycles between frames. The instruction set allows
  an entry right after RETI, so the program, not the design, never ended. The
  generator now keeps the frame handler from raising a software source, which
  ``dv/gen/tests`` checks, and the suite runs both seeds. After the change
  random_edges passed at seeds 1 to 8, 105, 112 and the 13 seeds from 101 to
  130 whose programs changed, and reset_edges_core at seeds 1, 3 and 4.
- reset_edges_core, which ran with the changed generator, failed at seeds 102
  and 124 at the first frame edge after the program, run again after the core
  reset, wrote DESC and START while channel 0 still streamed (122 cycles later
  at seed 102). The channel ignores both while BUSY, but the channel view of
  the edge check started its walk again at descriptor A, so the edge found no
  descriptor ended in the view. The view now ignores a START while it follows
  a chain with no abort or error response, and the suite runs both seeds.
  With that change reset_edges_core passed at seeds 1, 3, 4, 101 to 115 and
  124, and dma_errors, dma_abort_bank, dma_abort_commit, host_dma_view,
  irq_dma, dma_pingpong and random_edges passed at their suite seeds.
- reset_core_events needs the AP read burst to outlast the RESET write. At the
  seven seeds the RESET write was answered 5 to 63 cycles after the event was
  taken, and the burst had ended by then. The traffic reader sends bursts of 1
  to 8 beats, and a short one can end first even with RREADY high in only 10%
  of the cycles. The test has since stopped demanding this, and its later
  runs at these seeds are given under Resets timed on events.

On the testbench with both changes every test of the suite passed at the seeds
it lists (179 runs, two at a time, through ``run_one`` as above). The cover
point counts and ``make coverage`` were not run on that build.

The timed reset tests ran with ``dv/run_tests.py --jobs 2`` at seeds 1 to 8,
and once each at seeds 9 to 20, and all runs passed with all events met. No
design fault was found. In a first version of the scripts, abort_wait at
seeds 4, 5, 7 and 8 and xfer_wait at core seed 7 found no open burst of the
overlay channel when they needed one, and those runs failed on
``RESET_EVENT``. DMA_ABORT is now written just after an overlay read starts, and
xfer_wait waits for one.

Copies of the system and debug tests with 0 to 30 cycles of memory latency and
bus event delays of up to 6 cycles also passed at seeds 1 to 10. They ran once
and are not in the suite.

With the cache check at the core reset and the relaxed command edge in the
testbench, the 51 runs of the existing tests that use a reset (those of
``reset_*``, ``dcache_reset``, ``dcache_errors``, ``debug_reset_halted``,
``irq_core_reset``, ``dram_data``, ``random_dram``, ``random_mixed``,
``random_edges``, ``region4``, ``icache_repart``, ``host_cmd_errors``,
``overlay_playback``, the DRAM kernels and the DRAM self-tests, at their suite
seeds) passed as well.

With the write predictions on, ``dv/run_tests.py`` ran all tests of the
suite at the seeds it lists (143 runs, in four batches), and all passed. The
first batch of 73 ran before the run was made to stop at the first unmatched
write, which changes nothing in a passing run.

The first run found two faults of the tests, not of the design. The APB model
held PENABLE after PREADY for the MEM_DATA write that ``reset debug_busy``
leaves in flight, so the debug unit took a second write at MEM_ADDR + 4 in
``debug_reset_halted``, which the trace had copied into the model before. The
model now lowers PENABLE at PREADY. ``dma_errors`` wrote DTCM rows to DRAM that
no one had written since the reset, and its script now fills them.

==================================  ==========================================
Run                                 Writes matched
==================================  ==========================================
random_mixed, seed 1                7,434 AP writes, 11,708 DMA rows, 1,469
                                    bursts
random_edges, seed 2                9,884 AP writes, 25,791 DMA rows, 3,230
                                    bursts
overlay_playback, seed 1            199 AP writes, 3,728 DMA rows, 646 bursts,
                                    1,440 W beats
dma_abort_bank, seed 1              2,581 AP writes, 640 DMA rows, 113 bursts,
                                    256 W beats
debug_session                       1,032 AP writes, 2 MEM_DATA writes
irq_pending_poll, seed 1            2 loads whose window bit differed from
                                    the model
==================================  ==========================================

Open-value runs
~~~~~~~~~~~~~~~

With the checks of Values the model leaves open, the MPU switch check and the
debugger write applied when its APB write ends, ``dv/run_tests.py --jobs 2``
ran the whole suite at the seeds it lists (178 runs) in 24 min 11 s of wall
time, build included, while other jobs shared the 8 cores. All runs passed and
all 156 cover points were hit. ``make test-model`` passed its 96 model and 19
assembler tests.

In ten loads a sync word or open bytes gave a legal value other than the
model's newest, in ``dma_overlay``, ``host_cmd_errors``, ``host_dma_view``
(seeds 1 and 2), ``icache_repart``, ``irq_latency`` (two loads),
``ovl_commit_stale`` and ``dcache_errors`` (seeds 1 and 2). In
``dcache_errors`` the load after the failed store-miss fill read the DRAM
bytes, so the design dropped the store (D-cache, Errors).
``dcache_errors`` and ``irq_sources`` left 16 bytes open in all.

Each check was made to fail once on a deliberate fault. The scratch testbench
was a copy of ``dv`` and ``rtl`` with one line changed, and the product was not
changed.

=====================  ===============================================  ==================================================
Check                  Fault                                            First failure
=====================  ===============================================  ==================================================
sync word              ``sync_selftest``                                cycle 305, ``expected=one of 5 seen=0``
IRQ_PENDING0           row F6 (``run_faults.py --rows F6``)             cycle 7008, ``expected=08000000 with bits
                                                                        08000000 either way seen=8010000``
open byte              scratch testbench giving an open byte its DRAM   ``dcache_errors`` seed 1, cycle 478,
                       value plus one                                   ``expected=one of 77/58/5977/5958/... and 8 more
                                                                        seen=5a5b5859``
byte never stored      ``fill_error_selftest``                          cycle 287, ``field=FILL_ERROR expected=3c (byte
                                                                        the core never stored) seen=79``
MPU set switch         ``mpu_switch_selftest``                          cycle 316, ``expected=no switch (no MPU_COMMIT
                                                                        open) seen=set 1``
DPC read               scratch testbench applying a DPC write at its    ``debug_dpc``, cycle 2114, ``field=PRDATA
                       trace record only                                expected=0000000c seen=00000018``
=====================  ===============================================  ==================================================

The DPC read was the one case where model and design disagreed. Debug unit
microarchitecture (Run control) gives one outcome, since RESUME starts at the
PC that a DPC write sets. The model took the write only when ``trace_o.dbg``
reported it, two cycles after the core took it, so a read right after the write
found the old PC in the model. The model was fixed, and the design was left as
it is.

Status-load runs
~~~~~~~~~~~~~~~~

We searched the test programs and ``dv/gen`` for the cache and DMA register
blocks and ran every suite test that loads a status register, at the seeds the
suite lists, with ``dv/run_tests.py --suite <list> --jobs 2``. The list has 35
tests and 74 runs, among them ``random_mixed`` 1 to 5, ``random_edges`` 1 to 8,
``random_dram`` 1 to 3 and the new ``dma_status_reads``. All 74 runs passed.
They checked 2,614 status loads against a list of legal values, 2,325 of them
inside a window, and the loads of BYTES inside a window with the loose-bit
check. ``make test-model`` passed its 106 model and 19 assembler tests.

The first run failed ``overlay_playback`` seed 2 at cycle 16,089. A load of the
STATUS of channel 7 read 0 right after the OVL_LOAD command, while the DMA model
already ran the overlay from the CMD write. The sequencer starts the channel
some cycles later, so the interface now lets such a run show the status of the
run before it, and the model keeps that value in the set until a load sees
BUSY 1. The design was not changed.

``dma_status_reads`` also shows that ABORT on an ended channel leaves STATUS
alone and that a DESC write to an idle channel reads back.

Each check was made to fail on a deliberate fault. The scratch testbench was a
copy of the worktree whose model took one fault at a time from an environment
variable, and the product was not changed. All runs used seed 1.

===================  ===============================  ================  ===========================================
Check                Fault in the scratch model       Test              First failure
===================  ===============================  ================  ===========================================
IC_INV_CTRL          no window at START               ic_inv_stale      cycle 2,170, ``expected=one of 0 seen=1``
DC_STATUS BUSY       no window at DC_CMD              dcache_walk       cycle 360, ``expected=one of 0 seen=1``
DC_STATUS sets       each walk one set shorter        dcache_walk       cycle 1,144, ``expected=one of 700/701
                                                                        seen=801``
DC_ERR               write-back errors left out       dcache_errors     cycle 703, ``expected=one of 0 seen=3``
DC_ERR_ADDR          each failed line 64 bytes        dcache_errors     cycle 419, ``expected=one of
                     higher                                             80030440/80030040 seen=80030400``
STATUS end           DONE given as ERROR              dma_status_reads  cycle 1,627, ``expected=one of 4/14/1/11
                                                                        seen=2``
STATUS BUSY          every run kept running           dma_status_reads  cycle 1,627, ``expected=one of 1/11 seen=2``
BYTES                16 added                         dma_status_reads  cycle 1,630, ``expected=one of 110
                                                                        seen=100``
BYTES in a window    largest descriptor divided by    dma_abort_bank    cycle 6,968, ``expected=00000400 with bits
                     16                                                 000003f0 either way seen=3e0``
COUNT                1 added                          dma_status_reads  cycle 1,630, ``expected=one of 4 seen=3``
DESC                 0x20 added                       dma_status_reads  cycle 1,303, ``expected=one of 110020
                                                                        seen=110000``
===================  ===============================  ================  ===========================================

Refused-line runs
~~~~~~~~~~~~~~~~~

The RTL on which the refused-line check was written let a load that the MPU
refuses allocate an MSHR, and a refused fetch start a demand fill. The three
tests that probe refused lines therefore failed on it, each at its first
refused access. They were not put in the known-failure list, because the
change of the LSU and fetch was merged together with them. These failures are
the self-test of the check on the design fault it is there for, and it fired
in each of these tests and at each seed. ``refused_selftest`` stays as the
self-test now that the change is in, and on that RTL it stopped at cycle 94 on
the fill of its load (ARADDR 8004_0010, ID 8). The cases below come from
``make test TEST=<name> [SEED=n]``.

================  ====  ======  ==========================  =========================================
Test              Seed  Cycle   Expected                    Seen
================  ====  ======  ==========================  =========================================
mpu_bus_load      1     3,737   no AR on 8004_0000 to       AR 8004_0000, ID 8 (D-cache fill for the
                                8004_03FF                   refused load in slot 1)
mpu_bus_fetch     1     3,797   no AR on 8004_0000 to       AR 8004_0000, ID 0 (I-cache demand fill
                                8004_03FF                   for the JR)
random_mpu        1     22,746  no AR on 8006_0000 to       AR 8006_00D0, ID 0 (demand fill for a
                                8006_03FF                   call)
random_mpu        2     23,239  as seed 1                   AR 8006_0210, ID 0 (demand fill for a call)
random_mpu        3     22,177  as seed 1                   AR 8006_00C0, ID 9 (D-cache fill)
random_mpu        4     21,311  as seed 1                   AR 8006_0050, ID 8 (D-cache fill)
random_mpu        5     21,659  as seed 1                   AR 8006_0090, ID 8 (D-cache fill)
random_mpu        6     21,525  as seed 1                   AR 8006_0230, ID 8 (D-cache fill)
================  ====  ======  ==========================  =========================================

To see each case of the directed tests on its own, we ran copies of them (not
committed) that declare one line at a time. Each refused load read its line:
slot 1 alone (line 8004_0000, ID 8), slot 2 alone and behind a DTCM load
(8004_0040 and 8004_0080), slot 1 beside an allowed miss (8004_00C0), slot 2
behind an allowed miss (8004_0100, ID 11), both slots (8004_0140 and 8004_0180,
IDs 8 and 9) and the load after the allowed fills (8004_03C0). The refused
store reads nothing (MPU microarchitecture, Data accesses on the bus). On the
fetch side the JR, the CALLR and the JR taken in EX1 in a trapping bundle each
start a demand fill (ID 0) of their line. The next line is read as well, by a
prefetch (ID 5) after each JR and by fetch running on past the CALLR target (ID
1). The predicted fetch of the last case would find its line already filled by
the case before, so in one more copy the first fill of that line was answered
with SLVERR, which keeps a line out of the I-cache. The line was then read
twice at seeds 100 and 101 and once at seed 102, and only once at seeds 200 and
201 with the predicted case left out, so a fetch that the BTB predicts into a
refused line reaches the bus too.

The check was also run where it must stay silent:

- ``mpu_faults``, ``mpu_random`` seeds 1 to 4, ``mpu_nomatch``,
  ``mpu_core_reset``, ``dram_data`` seeds 1 and 2 and ``fir64`` seeds 1 and 2
  passed on the testbench with the check. They declare no lines, so these runs
  show only that the testbench change left them as they were.
- ``random_mpu`` seeds 1 to 6 with the generated lines declared and all
  refused probes skipped (a copy with the gates turned into jumps) passed. On
  that RTL the traffic of the program, its fetch run-ahead and the prefetches
  did not read the page.
- ``random_mpu`` seeds 1 to 6 with all probes run and no line declared passed
  in lockstep, so the refused probes trap as the model says. Once ring 1 has
  written set 0, the programs run 8, 13, 10, 5, 12 and 14 refused probes (4,
  4, 4, 1, 1 and 4 of them calls). The runs took 49, 57, 48, 37, 53 and 44
  MPU faults in all. The ``random_mpu`` row of the results table above comes
  from the generator before these probes were added.
- Both directed programs with no line declared passed, with the trap logs
  equal to the lists in their ``check.py``.

We also ran them on a copy of the RTL that holds the fetch side of the change
only, before it was merged. There the I-cache takes no buffer for a miss that
the MPU check of fetch refused, and it prefetches only lines whose two granules
both allow fetch.

- ``mpu_bus_fetch``, ``refused_selftest``, ``mpu_faults`` and
  ``mpu_nomatch`` passed, and ``mpu_bus_load`` still failed at cycle 3,737 as
  above.
- The copies of ``mpu_bus_fetch`` that declare one line at a time passed for
  all 16 lines of the range.
- ``random_mpu`` seeds 1 to 6 failed on D-cache fills only (IDs 8 and 9).
  With the data probes skipped and the calls kept (a copy), seeds 1 to 6
  passed with 4, 4, 4, 1, 1 and 4 fetch traps on refused lines, while the
  same copy failed at its first refused call on the RTL before the change.

Last we ran them on a copy of the RTL with both sides of the change, the
fetch side above and the LSU side that keeps a refused load off the D-cache
master, again before they were merged. All 52 runs passed:

- ``mpu_bus_load``, ``mpu_bus_fetch`` and ``refused_selftest``.
- ``random_mpu`` seeds 1 to 6, with 8, 13, 10, 5, 12 and 14 MPU traps on
  refused lines, the number of refused probes that each program runs after
  ring 1.
- ``mpu_faults``, ``mpu_random`` seeds 1 to 4, ``mpu_nomatch``,
  ``mpu_core_reset``, ``dram_data`` seeds 1 and 2 and ``fir64`` seeds 1 and 2
  (18,755 cycles, as before).
- The copies of both directed tests that declare one line at a time, for all
  16 lines of each range.

``make coverage`` and the whole suite were not run on these copies. The
coverage results below come from the whole suite after the merge.

Code coverage
-------------

The whole lockstep suite runs once, on a testbench built in
``$BUILD/coverage`` with the line coverage of Verilator (``--coverage-line``), and
the coverage figures are checked as it ends. ``make test`` does this after the
unit tests, and ``make coverage`` runs the suite and the report alone. A run of
one test (``make test TEST=NAME``) uses the testbench in ``$BUILD/tb``, built
without coverage. ``dv/coverage/scope.vlt`` turns coverage off for the
testbench files, so only the RTL is counted, and the C model has no points.

Each run writes a separate ``coverage.dat``. The runner merges them with
``verilator_coverage`` into ``coverage.dat`` and an lcov file,
``coverage.info``, and ``dv/coverage/report.py`` gives the figures per unit
(the folder under ``rtl/``) and in total. ``--files`` adds a line per file.
``dv/run_tests.py --coverage --test NAME`` runs one test the same way while a
test is written. It writes no cover point counts, so the report needs the
whole suite.

The line figure counts the source lines that hold a coverage point. The branch
figure counts what verilator_coverage writes as lcov branches, which are the
arms of each ``if``, ``case`` and ``?:`` together with the statement blocks
that share a line with them. A module with several instances counts once, with
the hits of all instances added. Verilator marks a block as hit whenever it
runs, so a combinational block that is evaluated in each cycle counts all of
its lines whatever values it saw. Expression and toggle coverage are not
measured.

The targets are:

- 90% of the lines and 90% of the branches in total, after exclusions
- each cover point of Cover points hit at least once in the suite

Exclusions and misses
~~~~~~~~~~~~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds the code that no test can reach in the
top level, one range per line with the text of its first line and the reason::

   rtl/dma/mz_dma_chan.sv:246 "default: state_q <= ChIdle;" all eight channel states have their own arms

A range that starts at ```ifndef SYNTHESIS`` runs to its ```endif``. The report
fails when the first line of a range no longer holds the quoted text, so a
range that moved with an edit has to be moved as well. Code that a test could
reach is not excluded. It stays in the figures, and the holes are listed
below.

A figure below its target is printed as ``MISSED``. The target still passes
when the miss is listed in ``dv/coverage/known_misses.txt`` (the metric, the
figure it must not fall below and the reason) and named in Known issues, Missed
targets, as "line coverage", "branch coverage" or the name of the cover point.
A cover point is listed as ``cover:<point>`` with ``-`` in place of the figure.
The target fails when a tool is missing, a run fails or leaves no coverage
data, the data or the cover point counts cannot be read, a figure falls below
its listed floor, or a miss is not listed in both places.

Coverage results
~~~~~~~~~~~~~~~~

These are the figures of ``make test`` (its ``test-suite`` step, the same as
``make coverage``) in a clean-clone ``.ci/run`` of commit ea62e86, over the
240 runs of the suite, all of which passed.

=========  ======================  ======================
Unit       Lines                   Branches
=========  ======================  ======================
cache      1,169 of 1,171, 99.8%   519 of 521, 99.6%
common     24 of 24, 100%          15 of 15, 100%
core       2,311 of 2,326, 99.4%   1,127 of 1,133, 99.5%
core/exu   141 of 141, 100%        55 of 55, 100%
debug      235 of 235, 100%        87 of 88, 98.9%
dma        504 of 505, 99.8%       230 of 232, 99.1%
host       570 of 570, 100%        295 of 301, 98.0%
irq        102 of 102, 100%        46 of 46, 100%
mem        285 of 285, 100%        109 of 110, 99.1%
mpu        97 of 97, 100%          38 of 38, 100%
top        24 of 24, 100%          4 of 4, 100%
total      5,462 of 5,480, 99.7%   2,525 of 2,543, 99.3%
=========  ======================  ======================

All 163 cover points were hit. The 18 exclusions remove 122 points in the
assertion code of nine files, seven case defaults whose case already names all
states, and two arms of the write tracking of the cache master that need an
I-cache write or a WRAP write, neither of which the clients make.

``irq_nest8``, ``host_cmd_errors``, ``dma_errors``, ``debug_dpc``,
``user_creg`` and ``mpu_nomatch`` were written for holes of the first
measurement. Those were the two deepest interrupt levels, the argument errors
of the sequencer, the DMA error paths, the DPC write of the debugger, core-local
accesses that trap and an access that no MPU region matches. These holes were
left at an earlier measurement, and the table was not checked again against
the figures above:

=====  =====================  =====================================================
Unit   File                   Not reached by the suite
=====  =====================  =====================================================
cache  mz_dcache.sv           the invalidate of the line a walk evicts at its start
cache  mz_dcache_mshr.sv      a store to a line whose MSHR still holds a fill error
cache  mz_icache_regs.sv      a core write of IC_LOCK
core   mz_agu.sv              an MTC of an AG index in a cycle without a flush
core   mz_exu.sv              a late DMAC result caught in EX2 while EX2 holds
core   mz_fetch.sv            an aligner length code of 0, and F2's unpredict
                              request
core   mz_loop_predict.sv     a commit redirect to a loop's start or past its end
                              during a flush, and the stale self-mark step taken
                              from the step table
core   mz_lsu.sv              a D-cache error answer in EX2
debug  mz_debug.sv            a core register access or a MEM_DATA read that is not
                              answered in its first cycle
dma    mz_dma_chan.sv         a descriptor read answered with an error
host   mz_host_seq.sv         the waits of OVL_COMMIT and OVL_LOAD for a region
                              state that has not changed yet, and OVL_LOAD's BUSY
                              when the channel did not take the start
mem    mz_tcm.sv              a starved system request that is not granted
=====  =====================  =====================================================

From an empty ``$BUILD/coverage``, ``MAKEFLAGS=-j2 make coverage`` took 403 s
of wall time on this machine while other jobs kept its 8 cores busy (a load
average of about 12). The testbench build took 190 s of it, because Verilator
builds with two jobs whatever make is given, and the 125 runs took 216 s and
add up to 370 s of simulation. That run predates the merge of the suite and
coverage runs into one.

Mutation
--------

``dv/mutants/table.csv`` holds one-line faults drawn with shuf by
``dv/mutants/draw_mutants.py``. The first 30 rows cover fetch, issue and
execute, the execute leaf units, the LSU, the TCMs and the host, and a later
draw added four rows for each of the interrupt controller, the I-cache and
cache master, the D-cache, the DMA, the MPU and the debug unit, half of them
in control logic. One of those, M50, did not build (the fault turned a
nonblocking assignment into a comparison) and left the table. M55 and M56 were
not drawn. They were written with the fixes of R-16 and R-15 (Design review),
and each takes the MPU term out of one line, the I-cache demand allocation and
the LSU's D-cache load request. Each row names the test that must catch it, a
unit test target or a lockstep test written as ``test TEST=<name>``.
``make mutants`` applies each to a copy of the tree and runs that test, and
``make mutants-ci`` does the same for the units listed in
``dv/mutants/ci_units.txt``, which are all twelve.

A row whose test still passes is proved equivalent with
``dv/mutants/equiv_mutant.py`` and listed in ``dv/mutants/equivalent.txt``
with the module whose ports are compared and the modules left as black boxes,
or it is waived with its reason in ``dv/mutants/waived.txt``.

The script writes an eqy configuration for the row and runs eqy on it. The gold
design is the listed module as the repository holds it, and the gate is the
same module with the row's line changed in a copy of its file. Both are read
with ``read_slang -D SYNTHESIS`` from the whole of ``rtl/mz_dsp.f``, with the
same black boxes, and then flattened. eqy matches the nets of the two by name
and cuts the design into partitions at the matched nets, so every output,
every matched register and every input of a black box is compared. The bits of
a net are joined into one partition, except for the registers (the ``_q``
nets), which eqy splits into many small partitions. With the registers
joined, the BTB table of mz_fetch made a sat problem of 1.8 million variables
that ran out of memory.

Each partition is tried with two strategies in turn:

- ``sat``, temporal induction of at most 2 steps, 300 s per solver call
- ``sby``, ``smtbmc yices`` in prove mode at depth 2, for a partition that
  ``sat`` leaves undecided

A pass of either strategy is an induction proof, so it holds for any number
of cycles and not only up to the depth. A proof is recorded only when eqy ends
with PASS and the status of every partition is PASS. A failing or undecided
partition, a missing status, a crash of eqy, a missing eqy or a run longer
than 2,100 s is no proof. The script then lists the partitions and the
counterexample trace of each failing one, and it exits 1.

Each proof compares a module below mz_dsp, often with some of its sub-modules
left as black boxes. We take it as a proof for the whole design because of the
following:

- eqy drives the inputs of the compared module freely, so a pass holds for
  every input sequence, and therefore for every sequence that the rest of
  mz_dsp can produce. The rest of mz_dsp is the same in both designs.
- Each compared module is elaborated with the parameter values that mz_dsp
  gives it (``MzDefaultCfg`` and the default types and sizes). The proofs
  cover this configuration, not the reduced ones of the layouts.
- A black box is never declared in the row's file, and the script refuses one
  that is, so it is the same module in gold and gate. eqy compares its inputs
  as it does the outputs of the top. Both copies therefore see the same input
  sequence and, from the same state, give the same outputs.

read_slang cannot leave a module with a type parameter as a black box, so
mz_fetch_f2, mz_fetch_queue, mz_lsu_port and mz_dcache_regs are compared in
full.

eqy treats an X of the gold as a don't-care and lets an X of the gate take any
value in every cycle. The extra iteration of M05 reads ``queue_valid`` and
``queue_entry`` one word past the end, in the condition of the ``if`` that
sets ``region_match_o``. SystemVerilog takes an X condition as false, but with
a free X eqy fails the ``region_match_o`` partition with a trace in which the
word past the end is a valid match. The gate of M05 is therefore read with
every X set to 0 (``setundef -zero``), which gives that condition the value
SystemVerilog gives it. The gate of every other row keeps its X free.

A proof is deterministic in what it reads, so ``equiv_mutant.py --record``
writes a SHA-256 fingerprint of its sources to ``dv/mutants/proofs.txt``. The
fingerprint covers the row, the eqy configuration with its strategies and the
reading of X, the black boxes, every package and the file of every module in
the compared module's hierarchy, each with its comments and white space left
out. CI proves the row again only when that fingerprint has changed, and
otherwise reports the recorded proof. An edit of comments alone therefore
does not make CI prove a row again. A row is proved and recorded with
``python3 dv/mutants/equiv_mutant.py <row> --record --jobs 2``, which takes the
module and black boxes from ``equivalent.txt``.

We recorded five of the proofs one row at a time with that command and
``--timeout 7200``, on two cores shared with a layout run and the jobs of
other branches, which stretched the wall time to two to five times the CPU
time. Every partition was proved by ``sat``. The wall time and peak memory
are those of ``/usr/bin/time -v``, whose peak is that of the largest process,
and the CPU time is the sum of its user and system time.

====  ==========  ===========  ==========  =========  ========  ===========
Row   Module      Black boxes  Partitions  Wall time  CPU time  Peak memory
====  ==========  ===========  ==========  =========  ========  ===========
M33   mz_irq_arb  0            34          25 s       5 s       115 MiB
M45   mz_dma_buf  0            139         791 s      193 s     837 MiB
M05   mz_fetch    7            451         333 s      105 s     435 MiB
M04   mz_fetch    7            451         188 s      76 s      434 MiB
M18   mz_lsu      3            306         1,204 s    476 s     1,564 MiB
M41   mz_dcache   3            785         no proof
====  ==========  ===========  ==========  =========  ========  ===========

M41 has no eqy proof and is waived (``dv/mutants/waived.txt``), so ``make
mutants-ci`` runs ``make test-dcache`` on it and accepts its survival. With the
registers split, mz_dcache forms 785 partitions, and 512 of them are slices of
the tag, valid and dirty arrays, which took about 5 s of CPU time each. That
run was stopped after 881 s with 154 partitions passed and none failed. The
array entries alone would need about 45 minutes of CPU time, more than the
time limit. With every net joined instead, mz_dcache forms 275 partitions,
but ``sat`` had not finished the induction step of the whole dirty array
(685,000 variables) after 145 s of CPU time, nor that of the tag array (2.3
million variables). ``abc pdr`` in sby proved the joined dirty array in 7 s
of CPU time, and it had not finished the tag array (3,086 flops) after about
five minutes.

``make mutants-ci`` runs each listed row through ``equiv_mutant.py`` with one
eqy job, and the rows run two at a time on a 2-core machine. The script stops
eqy after 2,100 s, and ``run_mutants.py`` stops the row after 2,400 s. A row
with a current fingerprint adds no time. A stale row is proved again and adds
about its CPU time, since eqy then works on one partition at a time. All five
recorded rows stale at once would add about 860 s of CPU time, or about 8
minutes of wall time on two cores, since M18 alone takes 476 s.

A row fails the run when it survives without a proof or a waiver, when its
proof fails, when its line cannot be found, when its test or proof runs out of
time, and when its copy does not pass Verilator lint. A copy that does not
build tests nothing, so the run names each such row and exits with an error,
and the row must leave the table, as M50 did.

The first 30 rows gave 27 killed and 3 proved equivalent (M04, M05 and M18,
loop bounds moved one past the end of an array). The draw for the new units
first left six alive:

- M33 and M45 are loop bounds past the end of an array and are proved
  equivalent. In M45 the extra iteration writes an element that the next
  statement overwrites.
- M41 is a loop bound past the end of the D-cache RAM request arrays. It was
  proved equivalent by the Yosys script used before eqy, with the RAM wrapper
  as a black box. It has no eqy proof and is one of the two waivers that the
  table allows.
- M36 removes the hold of the I-cache's AR index while its request waits at
  the arbiter. It was waived while the I-cache itself still changed that
  request before its handshake. Since that was repaired, the ``ar_stable``
  assertion on the client port fails under the mutant in ``test-icache``, and
  M36 is killed.
- M46 makes an overlay descriptor raise FRAME. The DMA bench now checks that an
  overlay leaves FRAME clear, as the DMA note says, and kills it.
- M47 changes the reset value of the MPU's switch-done pulse. It was waived
  while the specification left MPU_COMMIT against a core reset open. The
  mailbox protocol now orders it (the switch is made in the first cycle after
  the core reset), and ``mpu_core_reset``, the test of the row, kills it. The
  command ends without a switch and STATUS reads 0.

M40 lets a B response clear the walk mark of the other write-back entry instead
of its own. It was killed while the D-cache bench raced a directed walk against
one left by the traffic. With that race removed it survived, because each
directed walk ended with both entries marked or none. The bench now walks a
single dirty line, so the walk ends with one write-back waiting for its B
response, and under the mutant BUSY does not fall.

Decisions
~~~~~~~~~

These cases were left open when the tests were written, and the tests take
them as follows:

- CORE_STATUS.HALTED is set only by a debugger halt, so a core held after the
  system reset reads CORE_STATUS = 0.
- The store data of a retire record is compared only in the bytes the store
  writes.
- Cause and fault address are compared only for a trapped bundle.
- A retire record and a system-port DTCM write in the same cycle reach the
  model in that order. Tests do not let the core read a byte that the host
  writes while the program runs, except a word named by ``sync_word``. A load
  can read the bank just before the host write lands and retire after its
  trace record, so a load of such a word may return any value of the set the
  model gives for it. Programs do not store to a sync word, because the order
  of a core store and a host write to one word is free.
- The starvation bound of the system port is checked from the AXI side as at most
  12 cycles of extra read latency over the worst latency without core
  traffic. That is the bound of the interface specification for a read queued
  behind two host requests, each of the three waiting 4 cycles at a bank.
- After the system reset the contents of the TCMs are unknown, so each test
  writes the memory it reads.

The directed tests derived from the Murphi counterexamples and deliberate bugs
are listed in the model checking note under "Directed tests for the RTL
testbench". Those that need the caches, the DMA or the loop buffers join the
suite with their units. The DTCM flag-byte case runs now as ``dtcm_rmw``.

Deliberate faults in the write checks
-------------------------------------

The faults below are deliberate test bugs. Each is one line changed in a copy of
the RTL under ``$BUILD/faults``, not in ``rtl``, and it shows that a check of
the predicted writes fires. ``dv/tests/faults.csv`` holds the rows and ``make
test-faults`` applies each one, runs its test and passes only when the run
fails with the named check. Each row needs a separate testbench build, so
the target is not part of CI, and the suite carries the cheaper
``dma_selftest``, ``host_selftest`` and the other checker self-tests instead.
Row F6 checks the bit-wise compare of an IRQ_PENDING0 load.

====  ===========================  ========================================  ================  ==========================================
Row   File                         Fault                                     Test run          What the check printed
====  ===========================  ========================================  ================  ==========================================
F1    ``rtl/dma/mz_dma_chan.sv``   the TCM address of every row after the    random_mixed      ``field=SYS_WRITE addr=00111290``, next
                                   first is 16 bytes past DST + r *          seed 1            row of channel 0 predicted at 00111280
                                   DST_STRIDE                                                  with the same data
F2    ``rtl/dma/mz_dma_chan.sv``   the DRAM address of every row after the   random_mixed      ``port=dma field=AR id=0 expected=addr
                                   first is 16 bytes past SRC + r *          seed 1            80200280 len 7 seen=addr 80200290 len 7``
                                   SRC_STRIDE
F3    ``rtl/host/mz_host.sv``      bit 0 of every AP write into the DTCM     host_bursts       ``field=SYS_WRITE addr=00100000``, the
                                   inverted                                  seed 1            AP's first beat predicted ...d1bc, seen
                                                                                               ...d1bd
F4    ``rtl/host/mz_host.sv``      every AP write into the DTCM goes to the  host_bursts       ``field=SYS_WRITE addr=00100010``, the
                                   other row of its 32 bytes                 seed 1            AP's first beat predicted at 00100000
F5    ``rtl/dma/mz_dma_buf.sv``    the system-port write of every sixth      dma_pingpong      ``field=SYS_WRITE addr=00111060``, next
                                   TCM row of a 128-byte group carries no    seed 1            row of channel 0 predicted at 00111050
                                   byte enable, so that beat is dropped
F6    ``rtl/irq/mz_irq.sv``        a load of IRQ_PENDING0 reads bit 16       irq_pending_poll  ``field=RD_DATA[1] expected=8000000
                                   inverted while bit 27 is pending          seed 1            seen=8010000``
F7    ``rtl/dma/mz_dma_buf.sv``    bit 0 of the third W beat of every DMA    dma_abort_bank    ``port=dma addr=80620020 field=WDATA
                                   write burst inverted                      seed 1            id=2``, predicted ...49c6 from 00118020,
                                                                                               seen ...49c7
F8    ``rtl/dma/mz_dma_buf.sv``    the last row of the first ping-pong       dma_pingpong      ``field=DMA_DONE channel=0``, edge at
                                   frame (00111770) carries no byte enable   seed 1            cycle 356 with row 00111770 still due
====  ===========================  ========================================  ================  ==========================================

``make test-faults`` on the testbench as committed caught all eight rows (8
passed, 0 failed). F4 first ran on ``boot``, which writes only the ITCM, and
that run passed, so the row names ``host_bursts`` since.

Formal proofs
-------------

``make formal`` proves properties of eight blocks with SymbiYosys and then runs
the same properties in Verilator. The blocks are those whose faults random
simulation reaches rarely, such as order, an entry lost or duplicated,
ownership of a shared port or a line, a stack that must return what it saved
and a bound on waiting. Each block sits in a harness in ``dv/formal/<name>``,
which holds the block, a shadow of what the unit note says must happen and the
assertions that compare the two.

- The harness takes the clock, the reset and a vector of free stimulus bits,
  and masks the bits into legal traffic. Valids are held with their payload
  until the handshake, a push needs room and a removal needs a held entry. The
  only assumption is the reset, which is low in the first cycle and high after
  it.
- The shadow is a reference queue (store buffer), a linear scan of the requests
  (interrupt arbiter and controller), a copy of the registers and the level
  stack (interrupt controller) or one watched entry, chosen freely by the
  solver, with the number of entries ahead of it. A proof for any choice of
  watched entry holds for all entries, so a lost, duplicated or reordered entry
  fails it. The MSHR harness watches one byte of one line buffer row in the
  same way.
- Where the neighbours of the block decide what it sees, the harness plays
  them by the rules of their unit notes. These are the commit stage for the
  interrupt controller, the install engine and an AXI slave for the MSHRs, and
  the store buffer for the drain choice of the LSU, which is the real
  mz_store_buffer.
- Data are cut to a few bits where only their identity matters. The solver
  still picks them freely, so a swapped entry shows up as a wrong value.
- Under ``FORMAL`` each property is an immediate assertion in a clocked block,
  the form SymbiYosys reads. Otherwise the same check is a concurrent assertion
  of the same name, and Verilator runs it.

The proofs use ``abc pdr``, which finds an inductive invariant itself, so most
harnesses hold no invariant about the internal state of the block. The interrupt
arbiter has no state beyond its two stages and closes with k-induction
(``smtbmc yices``). Note that Yosys checks an immediate assertion of a clocked
block one step after the values it reads, so its induction depth is 6 for a
two-stage pipeline.

Two harnesses read internal state by hierarchical name:

- The harness of the interrupt controller closes with k-induction at depth 8, and
  ``abc pdr`` did not finish on it (frame 7 after 4 minutes). Pending bits,
  enables, priorities and the stack persist, so induction needs them tied to
  the shadow. ``shadow_state`` compares the source, pending, enable, priority
  and active flops of the controller and the saved PC and STATUS of the watched
  level with the shadow, and is proved like the other properties.
- The MSHR harness reads the state, line and way of each MSHR, as the
  assertions of the block do, because ownership, the ready state and the
  room of a store do not reach the ports. ``store_ahead`` also reads
  ``store_first_q``. Run alone with ``sby`` on the loaded build host,
  ``abc pdr`` closed ``store_progress`` in 337 s and the two properties
  together in 139 s. Yosys reads no enum member through a hierarchical
  name, so the harness names the state codes in the order of the state type
  of the block.

The properties are these.

.. list-table::
   :header-rows: 1

   * - Harness
     - Property
     - Checks
   * - host_fifo
     - ``valid_matches_count``, ``ready_has_space``, ``ready_matches_count``
     - valid and ready follow the number of words held. Ready may still be low
       in the first cycle after reset, because it is a register.
   * - host_fifo
     - ``watched_inside``, ``head_is_watched``
     - the watched word is at the head exactly when the words pushed before it
       are gone, and it has the value it was pushed with
   * - store_buffer
     - ``count_matches``
     - ``count_o``, ``dram_count_o`` and the head valids follow the pushes and
       removals
   * - store_buffer
     - ``heads_match``
     - the two heads are the two oldest held stores, with their row, data,
       mask and flags, so no store is lost, duplicated or moved
   * - store_buffer
     - ``forward_youngest``, ``forward_hit``
     - a lookup hits exactly the bytes that held stores of its row write, and
       each byte comes from the youngest of them
   * - axi_arb
     - ``ar_one_grant``
     - at most one client has an AR handshake, and one an AW handshake, per
       cycle
   * - axi_arb
     - ``ar_forwarded``
     - every AR and AW granted to a client reaches the master once, unchanged
       and in grant order, through one register
   * - axi_arb
     - ``w_owner``, ``w_single_client``
     - the W channel of the master carries exactly the W of the client at the
       front of the AW grant order, which holds at most ``WQueueDepth``
       grants, and only that client sees WREADY
   * - axi_arb
     - ``demand_wait``
     - while an I-cache demand read waits and no write is open, the D-cache is
       granted at most once
   * - axi_arb
     - ``no_read_in_aw_grant``, ``read_after_write``
     - no I-cache read is granted in the cycle of an AW grant, nor for a line
       of the watched write from its AW grant to the B response that retires
       it (the oldest open write of its ID)
   * - irq_arb
     - ``candidate_exact``, ``kill_clears``, ``onehot_source``
     - two cycles after the requests, the candidate is valid exactly when a
       source requested, and it is the requesting source of the lowest
       priority number, the lowest source number on a tie. A kill in either
       of the two cycles before leaves no candidate. The one-hot output
       matches the source.
   * - sys_arb
     - ``grant_single``, ``grant_forwarded``
     - a grant reaches exactly the port whose request is on the system port,
       and that request is the port's own with the port as its source
   * - sys_arb
     - ``refused_stays``
     - a request the TCM refused is presented again in the next cycle,
       unchanged
   * - sys_arb
     - ``starvation``
     - a waiting port is passed over by at most two grants to other ports
   * - sys_arb
     - ``response_routed``
     - every response goes to exactly one port, and the watched request's
       response goes to its own port after exactly the responses of the
       requests taken before it
   * - irq
     - ``take_exact``
     - ``irq_pending_o`` is set exactly when the best request of two cycles
       before (lowest priority number, lowest source on a tie, none after a
       priority write in either cycle) is still pending and enabled and its
       priority is below the running level, and the candidate is that source
   * - irq
     - ``level_running``
     - ILEVEL is the lowest active level of the shadow stack, 8 when it is
       empty
   * - irq
     - ``reti_restores``
     - the RETI that pops the watched entry's level returns exactly the PC
       (bits 31:2) and STATUS saved at that entry
   * - irq
     - ``shadow_state``
     - the controller's flops equal the shadow, as described above
   * - dcache_mshr
     - ``one_owner``
     - no two MSHRs that are not free hold one line
   * - dcache_mshr
     - ``ar_one_per_id``
     - no fill read is sent for an MSHR whose previous read still has beats
       to come
   * - dcache_mshr
     - ``beat_in_buffer``
     - while an MSHR holds the watched line, the watched byte of the line
       buffer reads as the latest store to it, or else as the fill beat of
       its row once that beat is in. A beat lost, written to another row or
       written twice fails it.
   * - dcache_mshr
     - ``beat_forwarded``
     - a lookup of the watched row is answered from the line buffer exactly
       when its beat is in and no beat of the fill failed, with the same byte
   * - dcache_mshr
     - ``install_turn``
     - while an MSHR waits with its fill complete, at most three installs of
       other MSHRs start
   * - dcache_mshr
     - ``free_bound``
     - an MSHR whose fill is complete and good is free again within 48
       cycles. The worst fair wait is 43 cycles, for a dirty install under way,
       three dirty installs ahead of it and its own, each delayed once by a
       read-modify-write.
   * - dcache_mshr
     - ``store_progress``
     - a store miss that was refused while it had room (D-cache,
       Stores) is granted in the next cycle in which it has room again, for
       as long as its line stays on the port. The harness works the room out
       from the states, lines and ways of the MSHRs and the walk range.
   * - dcache_mshr
     - ``store_ahead``
     - while a store counts as refused with room, the block holds it ahead
       of the loads (``store_first_q``)
   * - lsu_drain
     - ``writes_exact``
     - every store write taken by a DTCM port, the D-cache store port or the
       register bus is a head of the store buffer that leaves in that cycle,
       with its address, data and byte enables, and every head that leaves is
       written once
   * - lsu_drain
     - ``row_order``
     - entry 1 leaves, alone or with entry 0, only when its row differs from
       the row of entry 0
   * - lsu_drain
     - ``entry1_passes``
     - entry 1 leaves only when both heads are DTCM stores in different banks
       or one is a DRAM store and the other a DTCM store, so a register store
       never leaves from entry 1 and is never passed

The store buffer harness assumes that entry 1 leaves alone only for another
row. ``row_order`` proves that rule, and more, on the drain choice of
mz_lsu_port, so the two harnesses together give order per address at the
LSU. The drain harness connects the real mz_store_buffer to mz_lsu_port by
the head ports, as mz_lsu does, and binds nothing else of mz_lsu.

Running the proofs
~~~~~~~~~~~~~~~~~~

``make formal`` runs ``make formal-prove`` and then ``make formal-sim``. Both
call ``dv/formal/run_formal.py``, and CI runs ``make formal`` after ``make
elab``.

- ``formal-prove`` runs each ``dv/formal/*/*.sby`` with ``sby -f`` in
  ``$(BUILD)/formal``, with a limit of 600 s per harness, and prints one line
  per task and property with its status, its kind and the task's run time. It
  fails when a property is not PASS (FAIL, or UNKNOWN when undecided), when
  sby, yosys-abc, yosys-smtbmc or a named solver is missing, when the status
  database lists no property or a task gives no result, and on the time limit.
- A task may leave properties of its harness to another task with
  ``chformal -assert -remove``, and the run fails when no task checks a
  property.
- A property listed as ``formal:<harness>.<property>`` in
  ``dv/tests/known_fail.txt`` that fails with a counterexample is printed with
  its reason and does not fail the target. Undecided, it still fails.
- ``formal-sim`` builds all harnesses at their default sizes, which are the
  sizes of the design, into one Verilator model with
  ``dv/formal/mz_formal_tb.sv`` and runs it for 40,000 cycles with a reset
  every 10,000 cycles (seed 1, ``SEED`` is not read). Each harness gets
  separate random bits. The run fails when an assertion fires and when a harness
  flagged no checked event, for example a popped watched word, a routed
  watched response or a cycle in which a refused store has room again. The
  MSHR harness offers a refused store again in three cycles of four, as the
  store buffer does, so that ``store_progress`` is reached in random traffic.
  The proofs leave this hold out, because the solver can choose the same
  stimulus.

Proof results
~~~~~~~~~~~~~

``formal-prove`` prints one line for each property of each task and ends with
a count of those lines (``formal: 49 of 49 properties hold``). The eight
harnesses have 39 properties in twelve tasks. host_fifo and sys_arb check
their five properties in each of their two tasks, and the three tasks of
dcache_mshr share its eight properties, so a full run counts 49. In the
clean-clone CI run of commit ea62e86, ``make formal`` gave 49 of 49, two of
them bounded (``install_turn`` and ``free_bound`` in the ``stores`` task),
and ``formal-sim`` ran the eight harnesses clean. ``dv/formal`` has not
changed since that commit.

We measured the times below with ``make formal`` on the 8-core build host
while other jobs ran. All properties of the tasks below are full proofs (PASS
in prove mode) at the sizes given, except in the bounded ``stores`` task of
the MSHR harness. SymbiYosys runs the tasks of one harness side by side, so
the MSHR harness uses three cores and the others at most two.

.. list-table::
   :header-rows: 1

   * - Harness and task
     - Kind
     - Sizes
     - Time
     - Left out
   * - host_fifo depth2
     - proof
     - 2 entries, 8-bit words
     - 0 s
     - the width of the real payloads
   * - host_fifo depth8
     - proof
     - 8 entries, 8-bit words
     - 21 s
     - as above
   * - store_buffer entries8
     - proof
     - 8 entries, one lookup port of four, one data bit per byte, rows 0 to 3
       pushed and 0 to 7 looked up
     - 147 s
     - the LSU's choice of drains (entry 1 leaves alone only for another row
       is assumed here and proved by lsu_drain), the limit of six DRAM
       entries
   * - axi_arb queue2
     - proof
     - W order queue of 2 and 2 tracked writes (4 and 4 in the design), two W
       data bits, addresses below 512
     - 48 s
     - R, write IDs other than 0, 1, 8 and 9, withdrawn AR requests, the
       demand bound while a write is open, the sizes of the design
   * - irq_arb sources64
     - proof, k-induction depth 6
     - 64 sources, 8 priorities, as built
     - 5 s
     - pending and enable bits, which the irq harness covers
   * - sys_arb depth2
     - proof
     - 3 ports, response queue of 2, 4 data bits
     - 17 s
     - the TCM's own starvation count
   * - sys_arb depth4
     - proof
     - 3 ports, response queue of 4 as built
     - 22 s
     - as above
   * - irq sources64
     - proof, k-induction depth 8
     - 64 sources, 8 priorities, every PC bit, as built
     - 33 s
     - STATUS.IE, the run state and the core-reset sequence, which the commit
       stage adds to the take, and register read data
   * - dcache_mshr mshrs4
     - proof of ``one_owner``, ``ar_one_per_id``, ``beat_in_buffer`` and
       ``beat_forwarded``
     - 4 MSHRs as built, 2 sets (128 built) of 4 lines each, one data bit per
       byte, the watched byte fixed at byte 5 of row 2 of one line
     - 154 s
     - the MSHR wait, the error state's wait for the pipeline, other watched
       positions
   * - dcache_mshr stores
     - bounded, depth 64, ``install_turn`` and ``free_bound``
     - as above with store misses only, an AXI slave that is always ready and
       never fails, no walk, stall or dirty victim
     - 90 s
     - loads, fill errors, walks, stalls and dirty victims, and traces longer
       than 64 steps
   * - dcache_mshr progress
     - proof of ``store_progress`` and ``store_ahead``
     - as mshrs4, with a lookup on both slots in every cycle in which the
       install engine lets loads in, each of them a miss
     - 205 s
     - store hits (the tag hit of the store is tied low), lookups that hit
   * - lsu_drain entries8
     - proof
     - 8 entries and 64-bit data as built, two rows per DTCM bank and in each
       of the DRAM and register windows
     - 7 s
     - loads and forwarding, the limit of six DRAM entries, the EX1 address
       add, whose operands are the EX1 address and zero

The harnesses are proved one after the other, and the Verilator build and run
takes about 35 s. The interrupt, MSHR and drain harnesses took 2 min 38 s of
the first run below, most of it the MSHR proof. Each row is one run of ``make
formal`` on the 8 cores:

=========================================================  ==============  ===========
Run                                                        Load            Time
=========================================================  ==============  ===========
first                                                      not given       7 min 22 s
second                                                     about 13        10 min 51 s
after small changes to the interrupt and drain stimulus    about 10        8 min 59 s
=========================================================  ==============  ===========

The two dcache_mshr rows were measured again after design review case R-14 was
fixed, with ``formal-prove`` of that harness alone (``python3
dv/formal/run_formal.py prove --harness dcache_mshr``) at a load of about 9.
The progress row comes from the same command on three cores at a load of about
10, where the harness took 206 s. Its first two tasks alone took 152 s on the
same day, so the progress task adds about a minute to ``make formal`` and 212 s
of CPU time.

At the design sizes of the arbiter (a W queue of 4 and 4 tracked writes)
neither a proof nor a useful bound finished. ``abc pdr`` was stopped after
150 s, and ``abc bmc3`` needed 268 s for its tenth step, so those sizes run in
``formal-sim`` only.

The MSHR harness stands for the design at its small sizes for these reasons.

- The number of sets only decides which lines meet in a set. Two sets of two
  ways hold the claims of all four MSHRs, and four lines per set let a third
  miss to one set wait, as in the design. The 128 sets of the design add only
  sets that do not meet.
- One data bit per byte still tells a beat from another beat or a store,
  because the solver chooses the bits.
- The watched byte is fixed because ``abc pdr`` did not finish with a free
  choice of line, row and byte (frame 4 after 150 s, at 2 MSHRs). The first
  row of a fill is free, so row 2 arrives as the first, second, third or
  fourth beat, and every row and byte goes through the same loop body of the
  line buffer. ``formal-sim`` watches free positions at the design sizes.
- The ``stores`` task keeps only the traffic that refills MSHRs as fast as they
  are freed, which is the case that starved MSHR 3 before design review case
  R-14 was fixed. A counterexample there is one of the full harness, whose
  traffic includes it. With the whole traffic, ``abc pdr`` gave no result for
  the two wait properties in 600 s, so they are checked in this bounded task
  only.

Each harness was run once against a deliberate fault in a scratch copy of the
RTL, which was not committed. Each fault was caught by the property named,
with the counterexample depth that SymbiYosys reported (steps from reset), and
by the same property in Verilator at the cycle given, counted from the start
of the run with its three reset cycles.

.. list-table::
   :header-rows: 1

   * - Harness
     - Fault in the scratch copy
     - SymbiYosys
     - Verilator
   * - host_fifo
     - a push writes the entry at the read pointer
     - ``head_is_watched``, depth 5 at both sizes
     - ``head_is_watched``, cycle 11
   * - store_buffer
     - the lookup scans the entries youngest first, so the oldest hit wins
     - ``forward_youngest``, depth 3
     - ``forward_youngest``, cycle 12
   * - axi_arb
     - the range of a tracked write leaves out its last line
     - ``read_after_write``, depth 3
     - ``read_after_write``, cycle 32
   * - irq_arb
     - a tie goes to the higher source number
     - ``candidate_exact``, depth 4
     - ``candidate_exact``, cycle 11
   * - sys_arb
     - a refused request is not locked to its port
     - ``refused_stays``, depth 4 with a queue of 2 and 3 with a queue of 4
     - ``refused_stays``, cycle 15
   * - irq
     - entry saves the PC and STATUS in the slot of the running level instead
       of the slot of the level entered
     - ``shadow_state``, depth 7
     - ``reti_restores``, cycle 762
   * - dcache_mshr
     - a fill beat is written to the row of its beat count, without the first
       row of the burst
     - ``beat_in_buffer`` and ``beat_forwarded``, depth 6 (task mshrs4)
     - ``beat_in_buffer``, cycle 254
   * - lsu_drain
     - entry 1 drains beside a DTCM store in entry 0 without the bank compare
     - ``row_order`` and ``entry1_passes``, depth 5
     - ``row_order``, cycle 481

The Verilator cycles of the first five rows were measured when the testbench
held five harnesses. Each harness now draws other random bits, so those
cycles would differ today.

Twelve further faults were run through ``formal-prove`` only, and each failed
the properties in its row.

.. list-table::
   :header-rows: 1

   * - Harness
     - Fault in the scratch copy
     - Properties that failed
   * - host_fifo
     - ready set with the FIFO full
     - ``ready_has_space`` and ``ready_matches_count`` at 8 entries,
       ``head_is_watched`` at 2
   * - store_buffer
     - entry 0 shifted out when entry 1 leaves alone
     - ``count_matches`` and ``heads_match``
   * - axi_arb
     - the D-cache always wins a tie of demand reads
     - ``demand_wait``
   * - axi_arb
     - the W order queue pops on every beat instead of the last
     - ``w_owner``
   * - irq_arb
     - a kill leaves stage 2 valid
     - ``kill_clears`` and ``onehot_source``
   * - sys_arb
     - round robin restarts at port 0 after each grant
     - ``starvation``
   * - sys_arb
     - responses routed by the write pointer of the order queue
     - ``response_routed``
   * - irq
     - the take check also lets a candidate at the running level in
     - ``take_exact`` at depth 6
   * - dcache_mshr
     - a miss joins only an MSHR that is already filling, so a second miss to a
       line waiting for its read takes another MSHR
     - ``one_owner`` at depth 4
   * - dcache_mshr
     - the installer always takes the lowest-numbered ready MSHR, as before
       design review case R-14 was fixed
     - ``install_turn`` at depth 29 and ``free_bound`` at depth 63 (task
       stores)
   * - lsu_drain
     - a DRAM store in entry 1 drains past a register store in entry 0
     - ``entry1_passes`` at depth 3
   * - lsu_drain
     - a DTCM drain sends the data of entry 0 on either port
     - ``writes_exact`` at depth 3

Two faults of the store grant were put into scratch copies of
mz_dcache_mshr. Each fails the task progress, and the concurrent forms of the
property fire in Verilator:

- A refused store never goes ahead of the loads (``store_first_q`` left out
  of the grant). ``store_progress`` fails at depth 4. test-dcache fails at
  seeds 1, 2 and 3 on its bound check and on ``store_taken_when_free``, at
  cycles 45,539, 46,394 and 54,875.
- A refused store loses its place in a cycle in which it has no room
  (``store_first_q`` loaded without its own value). ``store_ahead`` fails at
  depth 4. Before ``store_ahead`` was added, ``store_progress`` failed at
  depth 5, where a walk over the line of the store starts after the refusal
  and ends. In ``formal-sim`` ``store_ahead`` fires at cycle 332, and
  ``store_progress`` and ``store_taken_when_free`` both fire at cycle 1,430
  once the run is let go on past errors. test-dcache passes all three seeds
  with this fault, because no walk runs in its store pressure phase and an
  MSHR is freed there at the end of an install, when no load is in EX2.

CI run time
-----------

``.ci/run`` runs lint, ``make test`` (the unit tests and the lockstep suite
with its coverage report), ``make elab``, ``make formal`` and ``make
mutants-ci``, and prints the time of each step. Its testbenches are built
through ccache, because each mutant builds a testbench again in a copy of the
tree and only the C++ of the mutated module differs. A second build of the mz_irq
unit testbench with one mutated line took 7.2 CPU seconds against 31.8 for the
first.

We measured four runs on clean clones. The first two ran before the compiler
cache was added, while up to three layout runs, a flat synthesis of the top
and other test builds kept the 8 cores at a load of 15 to 20. The third ran
with the cache on an otherwise idle machine. The fourth ran with the cache
under ``taskset -c 0,1``, while a flat synthesis of the top, a layout run and
test builds kept the other six cores busy:

=====================  ================  ====================  =================  =================
Step                   8 cores, 6120845  2 cores (taskset),    8 cores, 2be5d88,  2 cores (taskset),
                       under load        d12e2c5, under load   idle, with ccache  f6f6a43, with
                                                                                  ccache
=====================  ================  ====================  =================  =================
lint                   8 s               12 s                  9 s                9 s
``make test``          535 s             2,486 s               366 s              860 s
``make elab``          34 s              64 s                  22 s               32 s
``make formal``        577 s             505 s                 481 s              642 s
``make mutants-ci``    3,356 s           stopped after 15      718 s              2,319 s
                                         minutes, at row M16
                                         of 53
all steps              75 min 11 s       over 51 minutes       26 min 37 s        64 min 22 s
=====================  ================  ====================  =================  =================

Each of the four passed all steps it finished. The last two each ran 172
lockstep runs with all cover points hit, killed 47 mutants and proved 6
equivalent. In the third, ccache answered 71% of the C++ compilations of the
whole run from its cache. The third meets the aim of 30 minutes on 8 cores and
the fourth the aim of 90 minutes on 2. The lockstep and mutant runners take
their job count from the cores the process may use, so the pinned run ran two
jobs at a time, as a 2-core machine would.

A fifth run, on commit 9adcc02 with the MPU bus tests and mutation rows M55
and M56, used all 8 cores while a flat synthesis of the top and a layout run
were also going. It passed with 175 lockstep runs, 154 of 154 cover points, 49
mutants killed and 6 proved equivalent, and it was not repeated on an idle
machine:

=====================  ==============================  ==============================
Step                   8 cores, 9adcc02, under load,   3 cores (taskset), 78d8ad2,
                       with ccache                     under load, cold ccache
=====================  ==============================  ==============================
lint                   8 s                             10 s
``make test``          431 s                           692 s
``make elab``          31 s                            32 s
``make formal``        559 s                           626 s
``make mutants-ci``    937 s                           1,979 s
all steps              32 min 46 s                     55 min 39 s
=====================  ==============================  ==============================

The sixth run (last column) was pinned to three cores on a new machine whose
compiler cache started empty, while two layout runs, the synthesis and timing
analysis of the flat top and a gate-level run used the other five. It passed with 175
lockstep runs, 99.6% of lines, 99.1% of branches, 154 of 154 cover points, 49
mutants killed and 6 proved equivalent.

The clean-clone run of commit ea62e86, with an empty home folder, used all 8
cores beside two layout runs. It passed with 240 lockstep runs, 163 of 163
cover points, 49 mutants killed, 5 proved equivalent and M41 waived, in
26 min 46 s (lint 8 s, ``make test`` 380 s, ``make elab`` 18 s, ``make
formal`` 397 s, ``make mutants-ci`` 803 s). The CI service ran the suite of
commit 9be261c in 944 s. The clean-clone run of commit cdbedf3, with an empty
home folder on a machine of 8 cores beside gate-level runs, gave the same
counts, coverage and proofs in 20 min 18 s (lint 6 s, ``make test`` 289 s,
``make elab`` 16 s, ``make formal`` 283 s, ``make mutants-ci`` 619 s).
