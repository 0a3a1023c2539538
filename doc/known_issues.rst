Known issues
============

A test that fails stays in the suite and is listed in
``dv/tests/known_fail.txt`` with the pattern its failure must match. It then
runs in ``make test`` without failing the target.

Missing or incomplete features
------------------------------

No feature of the requirements is known to be missing.

Failing tests
-------------

No test of the suite is known to fail.

Missed targets
--------------

The layout target of a unit is every net routed, no router violation and no
negative slack at either corner at 2777 ps, with a minimum output delay of
-50 ps (``make pnr UNIT=<unit>``, implementation note, Layout).

- Layouts at the current constraints. mz_irq, mz_axi_arb, mz_debug,
  mz_dcache_wb, mz_icache, mz_dcache_mshr, mz_mpu, mz_host, mz_exu, mz_issue,
  mz_lsu, the reduced mz_dma and the reduced mz_fetch meet the target
  (implementation note, Sign-off figures). mz_btb, the reduced mz_dcache and
  mz_tcm missed it in two or more runs at the earlier clock of 2780 ps with a
  minimum output delay of +50 ps (items below), which does not check the hold
  of an output, and have not been laid out at the current constraints.

- Layout of mz_tcm. None of the three runs of ``make pnr UNIT=mz_tcm``
  finished (implementation note, mz_tcm). The best figures come from the
  third run (commit d3a91fa), whose clock tree was built again with
  ``syn/cts_paths.tcl`` and timed with placement parasitics. They are
  -1,600.4 ps of setup slack at WC from the read data of an ITCM macro to
  ``region4_req_o[40]``, -543.7 ps at WC from register to register and
  -661.8 ps of hold slack at BC, against 0 ps. The setup repair of the flow
  had reached -1,106.7 ps at ``region4_req_o[0]`` when the run was stopped.
  The loss is clock latency and wire on a die of 586 um, not the logic. A
  fixed floorplan of 426 x 388 um (``syn/tcm_macros.tcl``), taken through
  clock tree synthesis only and not routed, has -68.1 ps of setup slack at WC
  on the combinational grant paths from ``sys_req_i`` to ``sys_rsp_o`` and
  -84.5 ps of hold slack at BC, before repair and with referred port delays.
- Layout of mz_btb, the BTB of mz_fetch at full size, laid out alone. Both
  runs routed every net without a router violation and met hold, recovery
  and removal, but missed setup at WC on paths from an input to an output
  port, which have only the 1,112 ps between the two port budgets and which
  the BTB inside mz_fetch does not have to meet (implementation note,
  mz_fetch). The first run (commit 8594ca6) missed by 38.0 ps. The second,
  after the lookup was restructured so that every entry compares its own tag
  (commit 4e9eb47), is the best figure, -11.4 ps (TNS -26.4 ps) from
  ``lookup_word_addr_i[9]`` to ``target_o[7]``, against 0 ps.
- Layout of mz_dcache. Of the three runs planned for the D-cache
  (implementation note, Reduced runs), mz_dcache_wb and mz_dcache_mshr meet
  the target. The 8 KB unit without its MSHRs and write-back buffer missed
  setup at WC in both of its runs, on paths from an input to an output port
  that have only the 1,112 ps between the two port budgets. The best figure
  is that of the first run (commit 7d034d4), -20.7 ps (TNS -20.7 ps) from
  ``store_req_i[78]`` to ``store_gnt_o``, against 0 ps. The second run, after
  every tag was given its own store compare (commit 22f9492), missed by
  30.5 ps (TNS -105.1 ps) from ``u_mshr_ready_set_o[0]`` to
  ``u_wb_alloc_line_i[22]``, a path between the two cut instances. Paths that
  cross the cut are signed off by none of the three runs, and the flat
  ``make synth`` times them as register paths.

Weaknesses of verification
--------------------------

- The interrupt checker accepts an entry that was legal before core stores
  into the interrupt block drained, until a core-local load, a RETI or 32
  cycles have passed. It also accepts an entry of a line that fell in the
  last three cycles. A wrong entry inside those windows is not caught.
- AP writes to host registers reach the model when the slave accepts the beat,
  while the design performs them a cycle or two later. A core read of an A2D
  register is therefore compared only where the protocol orders it after the
  write.
- The interrupt latency test takes the issue cycle of the first handler bundle
  as its record's cycle less four, because the trace carries no issue time.
  Latency is measured only with the program and handlers in the ITCM.
- The DR-5 case of the latency test and its store case do not show the store
  buffer full when the request arrives. It is inferred from the store rate.
- An edge that rises while a W1C of its bit may still sit in the store buffer,
  or between the CORE_CTRL.RESET write and the core reset in the model, is left
  undecided. Its entry is accepted and its absence is not caught, and a load of
  IRQ_PENDING0 in that state may read its bit either way.
- The checks of where an edge comes from are partly coarse:

  - The DMA channel view reads SIZE, CTRL and NEXT of a descriptor from the
    model when the one before it ends, so software must not change those
    fields of a linked descriptor while the chain runs (SRC and DST may
    change).
  - The view counts dropped beats after an abort, which can only let a later
    edge pass.
  - A START is ignored while the view follows a chain that has seen no abort
    and no error response, as the hardware ignores it while BUSY. After an
    abort or an error the next START restarts the walk, even where it comes
    before BUSY has cleared.
  - System-port errors of the TCM side and DRAM rows below 0x8000_0000 are
    predicted from the address map and the region states at START, so a
    region that changes state during a transfer is not followed.
  - The channel edge check runs one way only, because the testbench does not
    know when software cleared FRAME. A missing channel edge is caught only
    by the ``expect_edges`` counts of the directed tests.
  - An overflow edge needs only PERF_IRQ_EN not zero, and the D-cache error
    edges are bounded by the errors on the cache master, not matched to them.
- The random programs enable source 16 (channel 0 frames) and 27 (command
  ended) in ``random_edges`` and ``reset_edges_core`` only. Sources 17 to 26
  are entered in directed tests only. A source of low priority can starve
  under the interrupt storm (``random_edges`` at seed 5 does not enter source
  16), so that test asks only that both sources rose and were not entered
  more often than they rose. Their entries are then checked by the wait
  bound alone. The program ends only while the handler of source 16 takes
  less time than a frame of channel 0, and a seed where it does not runs into
  the time limit of the runner.
- In the suite the random interrupt programs nest 6 levels deep at most.
  Depths 7 and 8 are reached only in ``irq_nest8``, a fixed chain of software
  sources, and in ``test-irq``.
- The model applies a core store to the MPU shadow set when the store retires,
  while the design drops a store still in the store buffer when MPU_COMMIT
  makes its set active. Tests finish their MPU writes with a load before asking
  for the commit.
- In ``random_mpu`` only the probe bundles and the guarded calls can fault, and
  each has its resume point set just before it. Ordinary window accesses,
  handlers and the user mode are not refused, and ``random_mixed`` still
  switches to a set that refuses nothing the program reaches.
- The performance counters are checked in part only:

  - Counter 4 is only bounded in ``debug_perf_events``, because the
    specification leaves open how long DE stays empty after RUN, a redirect
    or a miss. Its lower bound counts only the start and one straight section
    of ALU bundles.
  - Counters 1, 5, 6 and 8 are compared exactly in the same test, but only
    over a window whose edges find the cache master idle.
  - Counters 2 and 3 are compared in ``debug_stalls`` on one straight ITCM
    program without stores. A wait that meets another hold, a register access
    or a full store buffer is not counted there.
- ``debug_perf_miss`` bounds the I-cache demand and prefetch counts by the
  lines of code, because which code lines a prefetch reaches in time depends
  on the DRAM latency. ``debug_perf_events`` compares the same counters with
  the reads on the cache master instead.
- The resets of the ``reset_*_events`` tests are timed on what the ports show.
  SealWait, LiveWait, LoadWait and the MPU switch wait for nothing on a bus,
  so they are met only by a sweep of offsets after the CMD write, and no run
  shows which sequencer state a reset met. For REPART and DMA_ABORT a run shows
  a fill or burst open that was accepted before the command, not that the
  command was waiting for it.
- A core reset is started by an AP write, so it is timed on an event only to
  within the cycles between the write and its response. A short transaction
  can end first, and the reset then meets nothing. Such a run passes without
  the cover point of its event, so each ``reset_core_at_<event>`` point rests
  on the suite seeds where the reset did meet it. The first access of the core
  after its reset waits for the RUN of the AP.
- A command open across a core reset demands no edge of source 27 when it
  ends, because the edge may have met the reset.
- In ``loop_cost`` only one pair of levels nests (source 32 preempting the
  handler of source 28), and all entries come from irq_i[0] or IRQ_SET0.
- Where an entry lands on the exit bundle itself, the exit retires after RETI
  rather than after the last pass, and ``loop_cost`` does not time it.
- The reference model does not hold cache contents. Tests invalidate only
  lines without dirty data and write DRAM from outside only where the core does
  not hold the line, or where no bundle of the line retires before an
  invalidate of it ends.
- The commit-stage refetch of a core range invalidate (IC_INV_CTRL) is checked
  at the top in one sequence only. In ``ic_inv_refetch`` the two bundles that
  decode took from the old line wait in EX1 and DE behind a held BUSY load, and
  the refetch is taken when that load commits. On a scratch copy of mz_commit
  that answers every refetch at once without a redirect, seeds 1 to 3 fail on
  the first of them. ``ic_inv_stale`` still passes on that copy, because the
  branch on its BUSY load waits in decode and the fetch invalidate drops all
  younger words. ``ovl_commit_stale`` fails on it as well.
- The store-order check works per byte. A second write-back of a byte with the
  same value passes, so "exactly once" is checked as order and final value.
- A FETCH_BUS or LOAD_BUS trap is accepted anywhere the cache port has answered
  a read of that block or line with an error before, not only for the access
  that the failed fill served.
- The DMA model reads a linked descriptor when the one before it completes in
  the model (its last row landed or its last B response came) or when the core
  clears FRAME for a descriptor with WAIT. Software must not change a linked
  descriptor of a running chain at any other time.
- W data of a DMA write transfer is predicted from the DTCM of the model at the
  AW of the burst. Tests leave the source rows alone while such a transfer
  runs, and they write the rows first, because DTCM bytes not written since the
  reset read 0 in the model and random in the design.
- After an abort, an error or in a descriptor with a failing row, the rows a
  channel still writes are checked for order only. How soon a channel stops
  after an abort is checked in the DMA unit bench, not at the top.
- AP and MEM_DATA writes into the ITCM are predicted from the region states
  the AP knows. A write into a region whose OVL_LOAD transfer may already have
  sealed it would be predicted as landing, and no test makes one.
- The DMA model starts an overlay load at the CMD write when the script
  expects OVL_LOAD to succeed, and aborts a channel at each DMA_ABORT CMD
  write with a channel below 8. A core START racing OVL_LOAD on OVL_CH is not
  modelled, and no test makes one.
- The reference model does not hold DMA channel state, so the host view of
  DMA_STATUS and DMA_BYTES in the model is not compared. ``host_dma_view``
  checks those reads against the landed data and the transfers it set up.
- When a D-cache fill fails, a stored byte that DRAM does not hold yet is left
  open in the model with its newest store and its DRAM value, and the next
  load must read one of them. The store-order list of such a byte is not
  narrowed when the load shows that the store was dropped, so a later
  write-back of the dropped value would pass. ``dcache_errors`` and
  ``irq_sources`` leave bytes open.
- Loads of IC_INV_CTRL and DC_STATUS may read BUSY 0 at any point of their
  window, because nothing at the ports shows when an invalidate or a walk
  without write-backs has ended. A BUSY that falls too early is caught only
  where the data check after it fails.
- A failed D-cache fill may or may not set DC_ERR, since the testbench cannot
  tell whether its MSHR held store bytes. ``dcache_errors`` checks the store
  line in its script.
- The status of a DMA channel comes from the DMA model of the testbench, which
  also predicts the bursts and rows. A fault shared by that model and the
  design would pass. A W1C of DONE, ERROR or ABORTED or an ABORT written before
  a load has seen BUSY fall leaves that bit free until the next START, and a
  run that OVL_LOAD starts may show the status of the run before it until a
  load has seen BUSY 1.
- The set of a ``sync_word`` load holds every value since the previous record.
  After a stall the load reads its bank later than that, so a load that
  returns a value older than its own read is not caught.
- ``dcache_errors`` shows that the MSHRs are free after the errors by four
  fills open at once afterwards, not by reading MSHR state.
- The faults of ``make axi-selftest`` are applied between the master ports of
  the design and the memory models of a scratch testbench, and the two
  response ID rules see the fault on the checker input only. The target is
  not part of CI, to keep CI near its aim of half an hour on 8 cores
  (verification note, CI run time).
- ``creg_store_order`` checks that a core-register store leaves the store
  buffer after the DTCM store in slot 1 of its own bundle. Stores of older
  bundles have drained before a register store commits, so the test never has
  them in the buffer beside it, and their order is checked in the Murphi
  store-path model only.
- Code coverage is measured on the lockstep suite only, because the unit
  testbenches are built without it.
- Verilator counts a block as covered whenever it runs, and expression and
  toggle coverage are not measured. A combinational block evaluated in each
  cycle therefore counts in full, and the line and branch figures of ``make
  coverage`` say more about which code ran than about which cases it saw.
- No unit is below 80% of its lines or branches in ``make coverage``. The holes
  that are left (IC_LOCK writes, D-cache stores to a line with a failed fill,
  DMA descriptor reads with an error, the sequencer waits and a few pipeline
  corners) are listed in the verification note under "Coverage results".
- The loop check of the fetch unit testbench runs only in runs without
  injected BTB training. After an EX1 restore it leaves out a loop whenever a
  LOOP of it at another address was read since the last redirect, which is
  wider than the wrong-path case it stands for.
- Two rules of the Murphi models differ from the design. The store path
  model chooses the D-cache victim when the fill installs, and mz_dcache
  chooses it at allocation. The fetch side model keeps the failed mark of a
  region after a failed OVL_COMMIT until a new OVL_LOAD, and the sequencer
  clears it at the failed OVL_COMMIT (mailbox protocol, OVL_LOAD). ``make
  model`` therefore does not check the choice of the design in either case
  (model checking note).
- CI runs lint, ``make test`` (with the coverage report), elab, ``make formal``
  and the 55 mutation rows of ``make mutants-ci``, and the formal harnesses run
  one after another. The deliberate-fault targets ``make test-faults`` and
  ``make axi-selftest`` are not part of CI.
- Mutation row M41 is waived, not proved. Its extra loop pass writes the
  RAM request arrays of mz_dcache one column past their end, which changes
  nothing, but eqy did not prove mz_dcache in time, neither with its tag,
  valid and dirty arrays split into 512 partitions nor with each array joined
  into one (verification note, Mutation). The other five equivalent rows are
  eqy proofs.
- The eqy proof of mutation row M05 reads every X of its gate as 0. The
  mutant reads a queue word past the end in an ``if`` condition, which
  SystemVerilog takes as false for X, but eqy gives a free X any value and
  then fails the row at ``region_match_o``. A synthesis tool may also give
  that X any value, and M05 is proved only under the SystemVerilog reading of
  it. The other rows are proved with the X of the gate free.
- Verilator simulates the UDP flop models of the platform with blocking
  updates, so a flop fed by another flop through buffers alone can take that
  flop's new value in the same edge. The lockstep half of ``make gls`` builds
  with the flop models of ``dv/gls/asap7_seq.v`` instead, and every netlist
  of the gate-level table of the implementation note passes its tests with
  them. ``make gls UNIT=<unit>`` has no X check from reset, which runs only
  on a netlist of the whole top.
- The random draws of the AP model and of the script still share the one
  ``$urandom`` stream of Verilator. They run in the processes of the script,
  and with the mz_axi_arb or the mz_debug netlist they drew the same numbers
  as on the RTL, but only the line-for-line comparison of ``make gls
  UNIT=<unit>`` would show a build that changes their order.
- The mutation run counts any failing exit of a row's test as a kill.
  ``make test-debug`` and ``make test-mpu`` start with Verilator lint at
  -Wall, so a mutant of mz_debug or mz_mpu that only raises a lint warning
  would count as killed. So would a copy that passes the lint of the run but
  whose testbench does not build.
- The store progress proof of the MSHR harness (task ``progress``) ties the
  tag hit of the store low, so a store whose line is installed while it waits
  is outside it. In the store pressure phase of ``make test-dcache`` the loads
  mostly hit, because misses keep the install engine busy, and a store is then
  taken at the end of an install with no load in EX2. A refused store there
  seldom waits past the next cycle (at most 5 cycles in the three seeds), so
  only the proof checks the longer wait for a freed MSHR.
- The assertion ``store_taken_when_free`` of mz_dcache_mshr is written with
  ``[*0:$]`` repetitions. Verilator 5.052 matches such a repetition where its
  operand is false and misses the case of zero repetitions, so in simulation
  the assertion can both fire on a store taken in time and miss a store
  passed over in the next cycle with room. Only the proof of task
  ``progress`` and the bound of the store pressure phase check that rule.
- mz_dcache has no formal harness, so the bound on a hit store refused for a
  load on its columns (Design review, R-18) is checked only in simulation, by
  the hit store phase of ``make test-dcache`` and the assertion
  ``hit_store_taken_when_free``.
- ``make formal`` has harnesses for eight blocks. In the MSHR harness the
  line buffer check is proved for one watched position (byte 5 of row 2 of
  one line, with all beat orders), because the free choice of position did
  not finish. The wait of an MSHR for its install has no proof, only a
  bounded check of 64 steps under store traffic, and the MSHR in the error
  state, which waits for the pipeline, has no bound. The drain harness leaves out loads,
  forwarding and the limit of six DRAM entries.
- The interrupt harness lets the commit stage take any entry that
  ``irq_pending_o`` offers, so STATUS.IE, the run state and the core-reset
  sequence are outside it.
- The AXI arbiter harness holds each AR until its handshake, as the I-cache
  now does, so a withdrawn request is outside it. It leaves R idle, uses write
  IDs with bits 2 and 1 clear, and bounds the wait of a demand read only while
  no write is open.
- ``call_return`` bounds the average of the extra cycles over the calls,
  returns and back edges of its window, so one transfer that costs two cycles
  passes where others cost none. ``branch_cost`` and ``branch_cost_dram``
  bound each taken branch.
- No lockstep test fails when a hit store is granted while a walk decides
  its set, or when a store miss gets an MSHR inside the range of a running
  walk. Scratch copies of mz_dcache and mz_dcache_mshr with either check
  removed pass ``dcache_store_walk`` (seeds 1 to 6 and 1 to 4) and the other
  ``dcache_store_*`` tests at seed 1, although ``dcache_store_walk`` runs
  CLEAN_INVALIDATE walks against a stream of hit stores that must meet the
  walk on one set. Either the faults lose no data in these programs or the
  meeting does not fall in the deciding cycle. We have not looked inside
  the design to tell which.
- A core START that meets a DMA_ABORT of the idle channel from the command
  sequencer is tested only in ``make test-dma-checks``, where the testbench
  drives the abort of mz_dma directly. No lockstep test sends the CMD write
  through the host port, because the testbench's DMA model takes a host
  DMA_ABORT when the script issues it. The sweep of ``tb_dma`` accepts DONE
  as well as ABORTED, because it cannot tell which of its offsets puts both
  requests into one cycle at the channel.
- In ``debug_reset_mem_data`` a MEM_DATA read held open across the debug
  reset may end with PSLVERR, and it then has no read data to compare. Most
  such reads end that way, so the case of a read that returns its own word
  is reached rarely.
- The ``step_across_reset`` check of ``make test-debug`` does not wait for
  the end of the debug reset before the end of the step, so with its shortest
  delays the step may end inside the reset. ``debug_reset_step`` covers the
  case at the top.
- The dbg field of ``trace_o`` gives REGSEL as the index of a DPC write. The
  Interface specification does not define the index of kind 3, and the
  testbench expects 0, so the tests write REGSEL 0 before each DPC write.
- For a DRAM row outside DRAM the lockstep DMA model accepts ERR 1, 2 or 3.
  ``dma_desc_checks`` reads STATUS back and pins ERR 1.
- The two legal descriptors of 65,535 rows in ``make test-dma-checks`` run
  against a memory that answers at once, to keep the run short.

Weaknesses of the design
------------------------

- Issue waits for a D-cache fill with no bound other than the DRAM latency. An
  interrupt is taken while issue waits, so the latency bound holds.
- While a D-cache line is installed, DRAM loads are refused for up to 8 cycles,
  and two loads of one bundle meet on a D-cache column more often than on DTCM
  banks. The FIR over DRAM buffers (``make test TEST=fir64_dram``) takes 3.6%
  and 2.9% more cycles at seeds 1 and 2 (19,424 and 19,296) than over the
  DTCM (18,755 in ``make test TEST=fir64``).
- A DRAM store miss that needs a new MSHR is refused while an EX2 load of its
  set may allocate, or while the EX2 loads may take every free MSHR, because
  the grant does not wait for the EX2 tag compare. The store then goes ahead
  of the loads, and in that cycle a load miss of its set, or one that finds
  only its MSHR free, waits for a free MSHR even when the store hits.
  ``fir64_dram`` takes 19,424 and 19,296 cycles at seeds 1 and 2 with this
  rule, the figures of the verification note. A store refused in this way is
  taken in the first later cycle in which it has an MSHR (Design review,
  R-17).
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
  arbiter waits for the handshake of that request, and for a free buffer after
  it.
- No write is granted on the cache master while an I-cache read waits in the
  AR register of the arbiter, even a write to another line.
- A register loop count that is no larger than the back edges fetch
  predicted before it arrived, or exceeds them by 1024 or more, stays unknown
  to fetch and costs one repair of about five cycles at the loop exit. So does
  the exit of a loop whose register count had not reached fetch when a branch
  in it mispredicted.
- A register count that reaches fetch after a newer LOOP of the same loop was
  predecoded (two set-ups within about three bundles) is set against the newer
  count. No test produces this case. It can only cost a repair at the exit of
  that loop, because commit checks each back edge.
- RETI waits at issue for all older stores, not only for stores to the
  core-local block, so a handler that ends with DRAM stores returns later than
  it needs to. Narrowing the wait would need a count of core-local stores in
  the store buffer.
- Watchpoint hits with WP_CTRL.IRQ set in back-to-back bundles give a single
  edge of source 24, so a debug monitor sees one entry for several hits.
- An EX1 restore sets the loop counts only. A LOOP on the wrong path leaves
  its start and end in the fetch copy until the next set-up or commit
  redirect.
- A fetch invalidate restarts fetch whenever it is valid, without comparing the
  range with the words held, at about three cycles each.
- The internal debug reset leaves one flop and reaches 945 flop bits in
  mz_debug (``make elab``). The layout of mz_debug meets recovery and removal
  on its tree (implementation note, Layout). The trees of the system and core
  resets across the top will be timed only in a layout of the top.
- mz_lsu meets the earlier 2,780 ps clock alone by 380.8 ps (``make synth UNIT=mz_lsu``), which
  is 102.8 ps above the 10% margin kept for placement. A logically equal
  edit has moved the figure about as much in earlier runs (implementation
  note, Results). The worst path runs from bit 0 of ``op_i[1].offset``
  through the address add to bit 31 of ``dc_load_req_o[1].addr``, and that
  add cannot leave the path unless the load request moves out of EX1.
- mz_lsu selects the AG registers with its own copies of the AG number and
  ``use_ag``, loaded from decode. The copies hold only while mz_issue loads
  its EX1 operation register exactly when ``ex2_hold_o`` is low, which the
  assertion ``ag_copy_current`` checks in simulation. A change of the EX1
  load condition in mz_issue must change the copies with it.
- The LSU MPU check reads the EX2 address and a copy of the active set that
  mz_lsu registers in each cycle. Its result joins the cause of the slot in
  ``res_o``, which the commit point reads in the same cycle, so the compares
  now lie in front of the commit decision at the top, where the flat run of
  commit ae52184 meets with them. The copy is correct only because a set switch
  flushes EX1, which the assertion ``mpu_copy_current`` checks in simulation.
  A change of MPU_COMMIT that lets a bundle survive the switch in EX1 must
  revisit it.
- The same compares now also gate ``dc_load_use_o``, which reaches the MSHR
  allocation of mz_dcache. Before commit c67abeb the path went on through the
  allocation to ``store_gnt_o`` and the store buffer in mz_lsu. Summed from
  the netlists of ``make synth UNIT=mz_lsu`` and ``make synth UNIT=mz_dcache``
  at their port budgets, it took about 2,761 ps against 2,757 ps. The store
  grant now sees ``load_use_i`` only through the set compare and count that
  refuse a store beside an EX2 load (D-cache note, Stores), with 869.4 ps from
  ``lookup_i`` in ``make synth UNIT=mz_dcache_mshr``. The path has not been
  summed again. In the flat top it is a register-to-register path, and the
  worst register-to-register slack of the flat run of commit ae52184 is
  522.6 ps before layout. It crosses the cut of the
  D-cache layout, so no unit layout times it whole.
- mz_exu keeps copies of the EX1 fields that select data (the ALU function,
  the result select, the shifter fields and ``dmac_three``) and loads them
  from ``de_op_i``. They are correct only while mz_issue loads
  ``ex_op_q[Ex1]`` from ``de_op_o`` whenever ``hold_i`` is low and clears it
  on reset. The last word of a bundle for BTB training likewise assumes that
  ``ex1_info_i.fallthrough`` is the PC plus four times the length. The
  assertions ``result_ctrl_follows_op``, ``unit_ctrl_follows_op`` and
  ``last_word_is_sum`` check this in simulation, and a change of either field
  in mz_issue must revisit them. With the copies mz_exu meets the earlier 2,780 ps clock alone by
  471.4 ps (``make synth UNIT=mz_exu``), up from 271.1 ps.
- mz_issue meets the earlier 2,780 ps clock alone by 332.8 ps (``make synth UNIT=mz_issue``),
  above the 10% margin, only because ABC maps the netlist differently
  since mz_commit was split into three modules. Before the split it met by
  225.9 ps with the same logic (implementation note, Commit path of
  mz_issue). A later change to the unit can take the path from ``mem_res_i``
  to ``redirect_o.loop.start[0]`` below that margin again. The whole unit
  laid out at 2777 ps (commit cdbedf3) meets, with 22.1 ps of setup slack at
  WC on the input-to-output path from ``dbg_i`` to ``dbg_o``, after repairs
  that aim 20 ps past zero setup slack (implementation note, Sign-off
  figures).
- The whole top meets 2777 ps before layout by 374.4 ps (flat ``make
  synth`` on commit ae52184). The whole top has not been laid out, so the paths
  between units are timed only before placement, and those that cross the
  cut of a unit layout are signed off by no layout.
- The reduced mz_fetch meets the earlier 2,780 ps clock before layout by 571.7 ps (``make synth
  UNIT=mz_fetch PNR_SIZE=reduced``) and the full unit by 620.2 ps (``make
  synth UNIT=mz_fetch``), after the landed set-up register and the split of
  the loop predecode (implementation note, Loop state path of mz_fetch). The
  reduced unit laid out on commit cdbedf3 meets at 2777 ps, with 34.5 ps of
  setup slack at WC from ``f1_addr_q`` into the loop buffer.
- A hierarchical flow must flatten mz_fetch, whose worst path crosses several
  of its modules. Kept apart, they failed by 776.5 ps in a hierarchical run of
  ``make synth`` on the top (``SYNTH_HIERARCHICAL=1``), and by 179.8 ps in a
  hierarchical run of ``make synth UNIT=mz_fetch`` after the loop state
  change, on the F2 read of a loop buffer into the loop state.
