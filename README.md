# manzanita-dsp

manzanita-dsp is a three-issue VLIW audio DSP subsystem for an always-on audio
island, written in SystemVerilog for 360 MHz on ASAP7. This repository holds the
RTL, the reference model and testbench, the specification and the synthesis
and layout set-up.

```
   irq_i[31:0]        APB debug                     64-bit AXI4 slave (AP)
        |                 |                                   |
   +--------+       +----------+                +-------------------------+
   | mz_irq |       | mz_debug |                | mz_host                 |
   +--------+       +----------+                | registers, mailbox,     |
        |   halt, step, bp, wp |                | boot, command sequencer |
  +-----v----------------------v-----------+    +-------------------------+
  | mz_core                                |        | system port  | commands
  |  mz_fetch -> mz_issue -> mz_exu x3     |        v              v
  |     |          mz_mpu      mz_lsu      |   +-----------+   +--------+
  +-----|-------------------------|--------+   | mz_tcm    |<--| mz_dma |--> 128-bit AXI4
        | fetch                   | 2 ports    | ITCM 4+1  |   +--------+    master (DMA)
        +--------> mz_tcm <-------+            | DTCM 8 bk |
        |                         |            +-----------+
   mz_icache                 mz_dcache
        +------> mz_axi_arb <-----+
                     |
            128-bit AXI4 master (caches)
```

## Features

The following is built and runs in the tests:

- Bundles of one to three 32-bit operations with two compression bits per word,
  fetched as 16-byte blocks into an 8-word queue and aligned at one bundle per
  cycle, including bundles that cross blocks and lines.
- A two-way BTB with 2-bit counters, an 8-entry return stack, and two nested
  zero-overhead loops whose back edges and exits are predicted in fetch. Short
  bodies run from 8-word loop buffers, and the loop state is restored at each
  redirect.
- Three issue slots with ALUs in all of them. Slots 0 and 1 also hold a
  two-stage 32x32 multiplier, a three-stage dual 32x16 multiply-accumulate with
  a 49-bit sum and a complex shifter.
- 32 data registers with nine read and three write ports, four immediate
  registers fused into their consumers, full bypass, and precise bundle-atomic
  traps at the end of EX2.
- Two loads or stores of up to 64 bits per cycle, eight address generators
  (linear, modulo, bit-reversed) and an 8-entry store buffer with forwarding.
  Two of its entries are kept for TCM and register stores.
- 128 KB ITCM in four regions with LOADING, SEALED and LIVE states, and 128 KB
  DTCM in eight banks with bank-conflict replay and a four-cycle starvation
  bound for the system port.
- A 32 KB four-way I-cache for code in DRAM with critical-block-first fills,
  next-line prefetch, way locking and range invalidate. REPART converts up to
  three of its ways into ITCM region 4.
- A 16 KB two-way write-back D-cache for DRAM data with four MSHRs, hit under
  miss, a two-line write-back buffer and range clean and invalidate. A load
  miss squashes its bundle, which runs again once the beat it needs is in.
  Both caches share one 128-bit AXI4 master.
- An eight-channel DMA with linked 2D descriptors, ping-pong frames, four bursts
  outstanding on a second 128-bit AXI4 master, and abort per channel.
- An interrupt controller for 64 sources with eight nesting levels. PC and
  STATUS are saved per level in hardware, and the vectored entry is taken
  precisely at commit. RETI and WFI are supported.
- An MPU with two sets of 16 regions, which checks fetch, next-line prefetch
  and both data slots and switches sets at a bundle boundary. A refused fetch
  or load starts no read on the cache master.
- An APB debug unit with halt, resume, single step, four breakpoints, two
  watchpoints, register and TCM access and nine performance counters. Demand
  misses of each cache and I-cache prefetches are counted separately. Through
  DCTRL.IRQ or a watchpoint the debugger can interrupt the core instead of
  halting it.
- A 64-bit AXI4 slave with INCR, WRAP and FIXED bursts, host registers, 16
  doorbells in each direction, boot and core reset control, and the OVL_LOAD,
  OVL_COMMIT, REPART, MPU_COMMIT and DMA_ABORT commands. The AP can read the
  STATUS and BYTES registers of each DMA channel. The ID and CONFIG registers
  give the block, its release and its sizes to the AP and the core.

The known issues, among them the paths that miss timing, are listed in
doc/known_issues.rst.

## Documents

- doc/isa.rst, the instruction set
- doc/interface.rst, ports, address map, registers and resets
- doc/mailbox.rst, the host commands
- doc/microarchitecture.rst, with the unit notes in doc/uarch_*.rst
- doc/future_units.rst, the rules the units were built to
- doc/assembler.rst
- doc/verification.rst, the test plan and results
- doc/model_checking.rst, the Murphi models
- doc/implementation.rst, synthesis, timing and layout
- doc/design_review.rst
- doc/known_issues.rst
- include/mz_regs.h, the C register header

## Running

The tools are Verilator 5.052, slang, Yosys, Python 3 with NumPy and a C
compiler. The test command is

    make test

It runs the unit tests and then the whole lockstep suite once, on a testbench
built with line coverage, and checks the coverage figures at the end. `make
test TEST=fir64 SEED=3` runs one program in lockstep with the C model.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang |
| `make elab` | checks the elaborated design in Yosys |
| `make coverage` | the lockstep suite and its coverage report alone |
| `make formal` | the SymbiYosys proofs, then the same properties in Verilator |
| `make model` | the Murphi models (needs rumur) |
| `make mutants` | the mutation table |
| `make test-faults` | deliberate faults that the lockstep write checks must catch |
| `make axi-selftest` | deliberate faults on the two AXI masters of a scratch testbench, each of which must fire its AXI rule |
| `make synth` | synthesis for ASAP7 and timing at the slow corner |
| `make pnr UNIT=<module>` | layout of one unit with the OpenROAD flow on ASAP7, and its sign-off row |
| `make pnr-table PNR_UNITS="..."` | the sign-off rows of the units laid out so far |
| `make gls UNIT=<module> GLS_TEST=<test>` | a lockstep test (fir64 by default) with the routed netlist of a unit in place of its RTL |

`make axi-selftest` fires each of its 28 rules on its deliberate fault.
Without UNIT, `make gls` checks the netlist of `make synth` from unknown values
in Icarus and runs a lockstep test on it.

Units past 40,000 cells are to be laid out either at a reduced size from the
configuration struct (`PNR_SIZE=reduced`, for mz_fetch, mz_dcache and mz_dma)
or whole and alone (mz_exu and mz_issue). The reduced mz_dcache also leaves
out its MSHRs and write-back buffer, which are laid out alone. Of these runs
the reduced mz_fetch, the MSHRs and the write-back buffer have been made
(doc/implementation.rst, Layout).

## Results

Each figure was measured with the command in its row, on the current RTL
unless the row names a commit.

| Figure | Target | Measured | Command |
|---|---|---|---|
| 64-tap FIR, 1,024 samples, DTCM buffers | >= 2.5 MACs/cycle, <= 26,215 cycles | 3.49 MACs/cycle, 18,755 cycles | `make test TEST=fir64` |
| 64-tap FIR, DRAM buffers, second pass | none | 3.37 MACs/cycle, 19,424 cycles | `make test TEST=fir64_dram` |
| straight-line compressed code from ITCM | 1 bundle/cycle | 1.000 bundles/cycle | `make test TEST=straight` |
| straight-line compressed code from DRAM, warm I-cache | 1 bundle/cycle | 1.000 bundles/cycle | `make test TEST=straight_dram` |
| correctly predicted taken branch | <= 1 cycle | 0.50 cycles on average | `make test TEST=branch_cost` |
| correctly predicted taken branch from DRAM | <= 1 cycle | 0.50 cycles on average | `make test TEST=branch_cost_dram` |
| call and return from two call sites | <= 1 cycle | 0.00 cycles | `make test TEST=call_return` |
| loop back edge, bodies of 1 to 6 bundles, nested | no bubble | 0.000 cycles | `make test TEST=loop_cost` |
| loop exit after register counts and EX1 mispredicts | no bubble | 0 cycles at 164 exits | `make test TEST=loop_cost` |
| loop exit after an interrupt in mid-body and RETI | no bubble | 0 cycles at 1,785 exits after 2,360 entries | `make test TEST=loop_cost` |
| 64-point IMDCT kernel | none | 2,177 cycles | `make test TEST=imdct` |
| interrupt latency, every case of the test, from ITCM | <= 16 cycles | 7 cycles from irq_i, 9 from a doorbell write | `make test TEST=irq_latency` |
| playback slowdown during a 32 KB overlay load and commit | <= 5% | 0.73% | `make test TEST=overlay_playback` |
| line and branch coverage of the RTL over the lockstep suite, after exclusions | >= 90% each, every cover point hit | 99.6% of lines, 99.2% of branches, 162 of 162 cover points, 192 lockstep runs, all passing, at commit e1145b7 | `make test` (or `make coverage`) |
| worst setup slack at the slow corner, before layout, units alone | >= 0 at 2.78 ns | mz_issue 332.8 ps, mz_lsu 380.8 ps, mz_exu 471.4 ps, mz_dcache_mshr 562.7 ps, mz_fetch 620.2 ps, mz_dcache at 8 KB without its MSHRs and write-back buffer 347.4 ps (doc/implementation.rst, Reduced runs) | `make synth UNIT=<unit>` |
| worst setup slack at the slow corner, whole top, before layout | >= 0 at 2.78 ns | 289.0 ps, no failing endpoint, 494,413 cells, 45,458 flops, on commit 8594ca6; the RTL has changed since in the split of mz_commit and mz_loop_predict, proved equal, and the hit store rule of the D-cache (doc/implementation.rst, Results) | `make synth` |
| layout of a unit: nets routed, router violations, worst slack at WC and BC | every net, none, >= 0 at 2.78 ns | met with the port clock reference by mz_irq, mz_axi_arb, mz_debug, mz_host, mz_mpu, mz_icache, mz_dcache_mshr, mz_dcache_wb (two of the three D-cache runs) and the reduced mz_fetch (8 BTB entries, 10.7 ps at WC, commit 41b5404, RTL changed since) (doc/implementation.rst, Layout); mz_btb alone missed setup at WC by 38.0 ps on an input-to-output path in its first run; mz_tcm missed after three runs (-1,600.4 ps at WC after clock tree synthesis, from `syn/cts_paths.tcl`); mz_lsu missed after two runs, both stopped in detailed routing (0.9 ps at WC after global routing, 2,044 router violations when stopped); all three are known issues; mz_issue, mz_exu, the reduced mz_dma and the D-cache cut unit not laid out yet | `make pnr UNIT=<unit>` |
| whole-top netlist of `make synth` from unknown values in Icarus | every control output known after reset | known for 400 cycles after reset, netlist of commit 8e01a0d; the lockstep test on this netlist has not finished a run | `make gls` |
| routed unit netlist in the RTL top | one lockstep test passes | mz_irq with irq_latency, mz_axi_arb with dram_data, mz_debug with debug_session, mz_host with host_bursts, mz_dcache_wb with dram_smoke, mz_dcache_mshr with dram_data, mz_icache with icache_split, mz_mpu with mpu_faults, the reduced mz_fetch with fir64 | `make gls UNIT=<unit> GLS_TEST=<test>` |
| formal properties of the host FIFO, store buffer, LSU drain choice, cache and system port arbiters, interrupt arbiter and controller, and D-cache MSHRs | every property proved | 49 of 49 hold, two of them bounded at depth 64, some at reduced sizes (doc/verification.rst), and the same checks clean in Verilator at the design sizes | `make formal` |

The lockstep suite, the unit tests, the mutation table and the formal proofs
are described in doc/verification.rst, and the known issues in
doc/known_issues.rst.
