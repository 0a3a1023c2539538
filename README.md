# manzanita-dsp

manzanita-dsp is a three-issue VLIW audio DSP subsystem for an always-on audio
island, written in SystemVerilog for 360 MHz (2.777 ns) on ASAP7. The core runs
from its own TCMs, and caches serve code and data in DRAM. A host processor
(the AP) loads and controls the block through a 64-bit AXI4 slave, and a DMA
moves audio frames between DRAM and the DTCM.

```
  irq_i[31:0]      APB debug                     64-bit AXI4 slave (AP)
       |               |                                  |
  +--------+     +----------+    +--------+    +-------------------------+
  | mz_irq |     | mz_debug |    | mz_mpu |    | mz_host                 |
  +--------+     +----------+    +--------+    | registers, mailbox,     |
       |  halt, step, bp, wp |        | sets   | boot, command sequencer |
  +----v---------------------v--------v---+    +-------------------------+
  | mz_core                               |         |             | commands
  |  mz_fetch -> mz_issue -> mz_exu x3    |         |             v
  |                          mz_lsu       |         |         +--------+
  +----|---------------------|------------+         |         | mz_dma |--> 128-bit AXI4
       | fetch               | 2 ports              |         +--------+    master (DMA)
       |             +-------+--------+             |             |
       |             |                |        +----v-------------v----+
       |       +-----v-----+          |        | mz_sys_arb            |
       +------>| mz_tcm    |<---------|--------| host, DMA and debug   |
       |       | ITCM 4+1  |          |        +-----------------------+
       |       | DTCM 8 bk |          |
       |       +-----------+          |
  mz_icache                      mz_dcache
       +-------> mz_axi_arb <---------+
                     |
            128-bit AXI4 master (caches)
```

## Features

Every feature below runs in the lockstep suite or in a unit test of
`make test`. The tests named are described in doc/verification.rst and in the
unit notes.

| Unit | Feature | Tests |
|---|---|---|
| mz_fetch | Bundles of one to three 32-bit operations with two compression bits per word, fetched as 16-byte blocks into an 8-word queue and aligned at one bundle per cycle, also across blocks and lines | straight, straight_dram, icache_split, test-fetch |
| mz_fetch | A two-way BTB with 2-bit counters, an 8-entry return stack, and two nested zero-overhead loops whose back edges and exits are predicted in fetch. Short bodies run from 8-word loop buffers, and every redirect restores the loop state of fetch | branch_cost, call_return, loop_cost, loop_counts, loop_restore, isa_loop |
| mz_exu | Three issue slots with an ALU in each. Slots 0 and 1 also hold a two-stage 32x32 multiplier, a three-stage dual 32x16 multiply-accumulate with a 49-bit sum and a complex shifter | isa_alu, isa_mul, isa_dmac, isa_xsh, test-exu |
| mz_issue | 32 data registers with nine read and three write ports, four immediate registers fused into their consumers, full bypass, and precise bundle-atomic traps at the end of EX2 | isa_alu, isa_sys, isa_traps, random |
| mz_lsu | Two loads or stores of up to 64 bits per cycle, eight address generators (linear, modulo, bit-reversed) and an 8-entry store buffer with forwarding, in which DRAM stores may hold six entries | isa_ldst, dr6_store_load, dr7_ag_branch, test-mem |
| mz_tcm | 128 KB ITCM in four regions with LOADING, SEALED and LIVE states, and 128 KB DTCM in eight banks with bank-conflict replay and a four-cycle starvation bound for the system port | boot, bank_conflict, dtcm_rmw, host_itcm_offsets, test-mem |
| mz_icache | A 32 KB four-way I-cache with critical-block-first fills, next-line prefetch, way locking and range invalidate. REPART converts up to three of its ways into ITCM region 4 | straight_dram, icache_repart, icache_errors, ic_inv_stale, ic_inv_refetch, region4, test-icache |
| mz_dcache | A 16 KB two-way write-back D-cache with four MSHRs, hit under miss, a two-line write-back buffer and range clean and invalidate. A load miss squashes its bundle, which runs again once the beat it needs is in. Both caches share one 128-bit AXI4 master | dram_smoke, dram_data, dcache_walk, dcache_r1, dcache_errors, dcache_store_columns, dcache_store_merge, test-dcache |
| mz_dma | Eight channels with linked 2D descriptors, ping-pong frames, four bursts outstanding on a second 128-bit AXI4 master, and abort per channel | dma_pingpong, dma_abort_bank, dma_errors, dma_desc_checks, dma_overlay, test-dma |
| mz_irq | 64 sources and eight nesting levels. PC and STATUS are saved per level in hardware, the vectored entry is taken precisely at commit, and RETI and WFI are supported | irq_latency, irq_nest8, irq_wfi, irq_reti, irq_random, test-irq |
| mz_mpu | Two sets of 16 regions, which check fetch, next-line prefetch and both data slots and switch at a bundle boundary. A refused fetch or load starts no read on the cache master | mpu_faults, mpu_random, mpu_bus_load, mpu_bus_fetch, random_mpu, test-mpu |
| mz_debug | An APB port with halt, resume, single step, four breakpoints, two watchpoints, register and TCM access and nine performance counters, which count demand misses of each cache and I-cache prefetches apart. DCTRL.IRQ or a watchpoint can interrupt the core instead of halting it | debug_halt, debug_break, debug_session, debug_watch_read, debug_perf_miss, irq_sources, test-debug |
| mz_host | A 64-bit AXI4 slave with INCR, WRAP and FIXED bursts, host registers, 16 doorbells in each direction, boot and core reset control, the OVL_LOAD, OVL_COMMIT, REPART, MPU_COMMIT and DMA_ABORT commands, and the STATUS and BYTES registers of each DMA channel. The ID and CONFIG registers give the block, its release and its sizes to the AP and the core | host_bursts, host_errors, host_cmd_errors, irq_mailbox, host_dma_view, host_id, test-host |

The known issues, among them the layouts that miss timing, are listed in
doc/known_issues.rst.

## Running

The tools are Verilator 5.052, slang, Yosys with SymbiYosys, Yices and eqy,
Python 3 with NumPy and a C compiler. `make gls` also needs Icarus Verilog,
and `make synth` and `make pnr` need OpenROAD-flow-scripts (`FLOW_HOME`). The
test command is

    make test

It runs the unit tests and then the whole lockstep suite once, on a testbench
built with line coverage, and checks the coverage figures at the end.
`make test TEST=fir64 SEED=3` runs one program in lockstep with the C model.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang |
| `make elab` | checks the elaborated design in Yosys |
| `make test-<unit>` | one unit testbench (fetch, exu, mem, icache, dcache, dma, irq, mpu, debug, host) |
| `make coverage` | the lockstep suite and its coverage report alone |
| `make formal` | the SymbiYosys proofs, then the same properties in Verilator |
| `make mutants-ci` | the mutation rows of the units in dv/mutants/ci_units.txt |
| `make mutants` | the whole mutation table |
| `make model` | the Murphi models (needs rumur) |
| `make test-faults` | deliberate faults that the lockstep write checks must catch |
| `make axi-selftest` | deliberate faults on the two AXI masters of a scratch testbench, each of which must fire its AXI rule |
| `make synth [UNIT=<module>]` | synthesis for ASAP7 and timing at the slow corner, of the top or of one unit |
| `make pnr UNIT=<module>` | layout of one unit with the OpenROAD flow on ASAP7 |
| `make pnr-table PNR_UNITS="..."` | the sign-off rows of the units laid out so far |
| `make gls` | the netlist of `make synth` from unknown values in Icarus, then a lockstep test on it |
| `make gls UNIT=<module>[,<module>...] GLS_TEST=<test>` | a lockstep test (fir64 by default) with the routed netlists of one or more units in place of their RTL, in one build, whose log must match the same test on the RTL line for line |
| `make gls-dma-reduced` | tb_dma at 2 channels and 2 slots with the routed netlist of the reduced mz_dma |
| `make gls-fetch-reduced [FETCH_GLS_NETLIST=<netlist>]` | tb_fetch at 8 BTB entries with the routed netlist of the reduced mz_fetch, every mode on seeds 1 to 3 |
| `make test-fetch-reduced` | tb_fetch at 8 BTB entries with the RTL, the seeds and modes of test-fetch (part of `make test`) |

## Results

Each figure was measured with the command in its row, on the current RTL
unless the row names a commit.

| Figure | Target | Measured | Command |
|---|---|---|---|
| 64-tap FIR, 1,024 samples, DTCM buffers | >= 2.5 MACs/cycle, <= 26,215 cycles | 3.49 MACs/cycle, 18,755 cycles | `make test TEST=fir64` |
| 64-tap FIR, DRAM buffers, second pass | none | 3.37 and 3.40 MACs/cycle, 19,424 and 19,296 cycles at seeds 1 and 2 | `make test TEST=fir64_dram` |
| straight-line compressed code from ITCM | 1 bundle/cycle | 1.000 bundles/cycle, no cycle lost in 2,000 | `make test TEST=straight` |
| straight-line compressed code from DRAM, warm I-cache | 1 bundle/cycle | 1.000 bundles/cycle, no cycle lost in 2,000 | `make test TEST=straight_dram` |
| correctly predicted taken branch | <= 1 cycle | 0.50 cycles on average, 1 at most at any of 197 branches | `make test TEST=branch_cost` |
| correctly predicted taken branch from DRAM | <= 1 cycle | 0.50 cycles on average, 1 at most at any of 197 branches | `make test TEST=branch_cost_dram` |
| call and return from two call sites | <= 1 cycle | 0.00 cycles | `make test TEST=call_return` |
| loop back edge, bodies of 1 to 6 bundles, nested | no bubble | 0.000 cycles | `make test TEST=loop_cost` |
| loop exit after register counts and EX1 mispredicts | no bubble | 0 cycles at 164 exits | `make test TEST=loop_cost` |
| loop exit after an interrupt in mid-body and RETI | no bubble | 0 cycles at 1,785 exits after 2,360 entries | `make test TEST=loop_cost` |
| 64-point IMDCT kernel | none | 2,177 cycles | `make test TEST=imdct` |
| interrupt latency, every case of the test, from ITCM | <= 16 cycles | 7 cycles from irq_i, 9 from a doorbell write | `make test TEST=irq_latency` |
| playback slowdown during a 32 KB overlay load and commit | <= 5% | 0.73% at seed 1, 0.92% at seed 2 | `make test TEST=overlay_playback` |
| line and branch coverage of the RTL over the lockstep suite, after exclusions | >= 90% each, every cover point hit | 99.7% of lines, 99.3% of branches, 163 of 163 cover points, 240 lockstep runs, all passing, at commit cdbedf3 | `make test` (or `make coverage`) |
| formal properties of eight blocks (doc/verification.rst, Proof results) | every property holds, a bounded proof with its depth | 49 of 49 hold (39 properties, counted once in each task that checks them), two of them bounded at depth 64, some at reduced sizes, and the same checks clean in Verilator at the design sizes, at commit cdbedf3 | `make formal` |
| deliberate faults in the lockstep write checks | every row caught | 8 of 8 caught | `make test-faults` |
| deliberate faults on the AXI masters | every rule fires | 28 of 28 rules fired | `make axi-selftest` |
| worst setup slack at the slow corner, whole top, before layout | >= 0 at 2777 ps | 374.4 ps, no failing endpoint, 501,852 cells, 45,708 flops, 76 macros, at commit ae52184 | `make synth` |
| whole-top netlist of `make synth` from unknown values in Icarus | every control output known after reset | known for the 400 cycles after reset, netlist of commit ae52184 | `make gls` |

The RTL of the current commit differs from that of the flat run (commit
ae52184) in comments only. The lockstep half of `make gls` on the
whole-top netlist has not finished: its Verilator build of the netlist
takes longer than the runs so far allowed.

### Units before layout

Worst setup slack at the slow corner of each unit alone with
`make synth UNIT=<unit>` (doc/implementation.rst, Results and Reduced runs).
These runs were timed at 2780 ps, the clock of the constraints before the
current ones.

| Unit | Slack (ps) |
|---|---|
| mz_issue | 332.8, commit 9be6ddc |
| mz_lsu | 380.8, commit a38e610 |
| mz_exu | 471.4, commit a38e610 |
| mz_dcache_mshr | 562.7, commit c67abeb |
| mz_fetch | 620.2, commit 717b00a |
| mz_dcache at 8 KB without its MSHRs and write-back buffer (`PNR_SIZE=reduced`) | 347.4, commit a38e610 |

### Layout

The units are laid out at 2777 ps with a minimum output delay of -50 ps.
Each row comes from `make pnr UNIT=<unit>` followed by
`make pnr-table PNR_UNITS=<unit>` on the commit in its last column, and
copies the table of doc/implementation.rst, Sign-off figures. Every row is
timed with the port clock reference and meets every sign-off figure (every
net routed, no router violation, no negative setup, hold, recovery or removal
slack at either corner). The RTL of each unit on the current commit is the
same as on the commit of its row, but for comments. Two rows are units
built smaller from the configuration struct (`PNR_SIZE=reduced`): mz_fetch
with 8 BTB entries and mz_dma with 2 channels and 2 buffer slots.

| Unit | Cells | Macros | Area (um2) | Util (%) | Nets routed | DRC | WC setup (ps) | WC TNS (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Recovery (ps) | Removal (ps) | Commit |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| mz_irq | 5,563 | 0 | 701.9 | 43.7 | all 5,670 | 0 | 450.1 | 0.0 | 35.2 | 809.9 | 3.3 | 1,471.1 | 45.4 | ad759a2 |
| mz_axi_arb | 4,281 | 0 | 507.8 | 44.3 | all 4,939 | 0 | 178.3 | 0.0 | 0.0 | 683.6 | 0.0 | 1,446.0 | 42.2 | ad759a2 |
| mz_debug | 7,521 | 0 | 912.6 | 44.2 | all 7,747 | 0 | 365.5 | 0.0 | 32.3 | 753.4 | 4.3 | 1,906.1 | 32.3 | ae52184 |
| mz_dcache_wb | 6,112 | 0 | 875.8 | 42.3 | all 6,340 | 0 | 825.9 | 0.0 | 42.5 | 977.2 | 8.4 | 1,906.8 | 42.5 | ad759a2 |
| mz_icache | 37,331 | 12 | 16,815.6 | 40.6 | all 39,634 | 0 | 167.9 | 0.0 | 27.4 | 616.2 | 5.2 | 1,140.4 | 27.4 | ae52184 |
| mz_dcache_mshr | 26,736 | 0 | 3,386.3 | 40.3 | all 27,053 | 0 | 180.7 | 0.0 | 37.6 | 594.2 | 9.0 | 1,625.9 | 37.6 | ad759a2 |
| mz_mpu | 22,693 | 0 | 2,632.9 | 31.9 | all 22,715 | 0 | 212.5 | 0.0 | 44.4 | 623.8 | 1.2 | 1,215.2 | 44.4 | ad759a2 |
| mz_dma | 33,210 | 0 | 4,072.4 | 41.2 | all 33,450 | 0 | 612.6 | 0.0 | 28.3 | 888.2 | 7.3 | 1,232.4 | 40.0 | ae52184 |
| mz_host | 26,478 | 0 | 3,383.3 | 32.2 | all 27,287 | 0 | 318.8 | 0.0 | 48.7 | 702.7 | 5.9 | 1,254.1 | 48.7 | cdbedf3 |
| mz_exu | 56,310 | 0 | 6,637.4 | 40.6 | all 57,384 | 0 | 246.4 | 0.0 | 4.6 | 789.3 | 2.7 | 1,256.7 | 41.0 | cdbedf3 |
| mz_issue | 60,485 | 0 | 6,964.7 | 44.1 | all 61,717 | 0 | 22.1 | 0.0 | 31.5 | 571.3 | 5.2 | 1,142.3 | 31.5 | cdbedf3 |
| mz_fetch | 46,064 | 0 | 5,530.5 | 40.7 | all 47,406 | 0 | 34.5 | 0.0 | 47.8 | 1,117.7 | 16.2 | 1,374.1 | 47.8 | cdbedf3 |
| mz_lsu | 39,354 | 0 | 4,953.3 | 31.5 | all 40,724 | 0 | 65.2 | 0.0 | 33.6 | 661.8 | 17.6 | 1,219.4 | 47.4 | cdbedf3 |

Each routed netlist below ran lockstep tests in place of its RTL inside
the RTL top (`make gls UNIT=<unit> GLS_TEST=<test>`, with the netlist of its
layout), with the nonblocking flop models of dv/gls/asap7_seq.v, and its log
matched that of the same test on the RTL top line for line. The netlists of
mz_irq, mz_axi_arb, mz_debug and mz_dcache_wb also ran together in one
build. The reduced mz_dma and mz_fetch netlists run in their unit
testbenches instead (`make gls-dma-reduced`, `make gls-fetch-reduced`).

| Unit | Test | Result |
|---|---|---|
| mz_irq | irq_latency | pass |
| mz_axi_arb | dram_data, irq_latency | pass |
| mz_debug | debug_session, debug_reset_mem_data, irq_latency | pass |
| mz_dcache_wb | dram_smoke, irq_latency | pass |
| mz_irq, mz_axi_arb, mz_debug, mz_dcache_wb together | irq_latency, dram_data, debug_session, dram_smoke | pass |
| mz_dcache_mshr | dram_data | pass |
| mz_mpu | mpu_faults, irq_latency | pass |
| mz_icache | icache_split, icache_error_refetch | pass |
| mz_dma | tb_dma, seeds 1 to 3, at 2 channels and 2 slots, without and with the directed checks (`make gls-dma-reduced`) | pass |
| mz_host | host_bursts, host_cmd_errors, irq_latency | pass |
| mz_exu | fir64, isa_dmac, random | pass |
| mz_issue | fir64, random, debug_step_dram_load, debug_break_replay, debug_reset_step | pass |
| mz_lsu | fir64, random, dram_data, mpu_faults | pass |
| mz_fetch | tb_fetch, every mode on seeds 1 to 3, at 8 BTB entries (`make gls-fetch-reduced`) | pass |

The netlist of mz_btb (commit 4e9eb47), standing in for the BTB of the full
mz_fetch, passed fir64 in the top of that commit, before the comparison with
the RTL log was added (doc/implementation.rst, Sign-off figures).

Three layouts miss, and all three are known issues. They were timed at the
earlier clock of 2780 ps with a minimum output delay of +50 ps and have not
been laid out at the current constraints:

- mz_btb alone at 64 entries routes every net without a router violation
  but misses setup at WC on an input-to-output path in both runs, by 11.4 ps
  at best (commit 4e9eb47, after its lookup was restructured).
- the 8 KB mz_dcache without its MSHRs and write-back buffer routes every net
  without a router violation but misses setup at WC on input-to-output paths
  in both runs, by 20.7 ps at best (commit 7d034d4, `store_req_i` to
  `store_gnt_o`).
- mz_tcm did not finish in three runs. The third, with its clock tree built
  again by `syn/cts_paths.tcl` and timed with placement parasitics, had
  -1,600.4 ps of setup slack at WC. A fixed floorplan of 426 x 388 um, taken
  through clock tree synthesis only, has -68.1 ps of setup slack at WC and
  -84.5 ps of hold slack at BC before repair.

Units past 40,000 cells are laid out at a reduced size from the configuration
struct (`PNR_SIZE=reduced`) or whole and alone (doc/implementation.rst,
Reduced runs). mz_exu and mz_issue are laid out whole, mz_fetch with 8 BTB
entries and mz_dma with 2 channels and 2 buffer slots.

## Documents

| Document | Content |
|---|---|
| doc/isa.rst | instruction set |
| doc/interface.rst | ports, address map, registers and resets |
| doc/mailbox.rst | host commands |
| doc/microarchitecture.rst | pipeline and memories, with the unit notes in doc/uarch_*.rst |
| doc/future_units.rst | rules the units were built to |
| doc/assembler.rst | assembler |
| doc/verification.rst | test plan and results |
| doc/model_checking.rst | Murphi models |
| doc/implementation.rst | synthesis, timing and layout |
| doc/design_review.rst | design review |
| doc/known_issues.rst | known issues |
| include/mz_regs.h | C register header |
