# manzanita-dsp

manzanita-dsp is a three-issue VLIW audio DSP subsystem for an always-on audio
island, written in SystemVerilog for 360 MHz on ASAP7. This repository holds the
RTL, the reference model and testbench, the specification and the synthesis
set-up.

```
                                             64-bit AXI4 slave (AP)
                                                      |
                                            +-------------------+
                                            | mz_host           |
                                            | registers, mailbox|
                                            | boot, commands    |
                                            +-------------------+
                                                 | system port
  +-------------------------------------+        v
  | mz_core                             |   +-----------+
  |  mz_fetch -> mz_issue -> mz_exu x3  |   | mz_tcm    |
  |     |                    mz_lsu     |   | ITCM 4x32K|
  +-----|-----------------------|-------+   | DTCM 8 bk |
        | fetch                 | 2 ports   +-----------+
        +------------>----------+---->------^
```

## Features

What is built and runs in the tests:

- Bundles of one to three 32-bit operations with two compression bits per word,
  fetched as 16-byte blocks into an 8-word queue and aligned at one bundle per
  cycle, including bundles that cross blocks and lines.
- Three issue slots with ALUs in all of them, and in slots 0 and 1 a two-stage
  32x32 multiplier, a three-stage dual 32x16 multiply-accumulate with a 49-bit
  sum and a complex shifter. 32 data registers with nine read and three write
  ports, four immediate registers fused into consumers, full bypass, precise
  bundle-atomic traps at the end of EX2.
- Two loads or stores of up to 64 bits per cycle, eight address generators
  (linear, modulo, bit-reversed) and an 8-entry store buffer with forwarding.
- 128 KB ITCM in four regions with LOADING, SEALED and LIVE states and 128 KB
  DTCM in eight banks, with bank-conflict replay and a four-cycle starvation
  bound for the system port.
- A 64-bit AXI4 slave with INCR, WRAP and FIXED bursts, host registers,
  doorbells, boot and core reset control, and the OVL_COMMIT command.

- A two-way BTB with 2-bit counters, an 8-entry return stack, and two nested
  zero-overhead loops whose back edges fetch predicts, with 8-word loop
  buffers for short bodies.
- An interrupt controller for 64 sources with eight nesting levels, PC and
  STATUS saved per level in hardware, vectored entry taken precisely at commit,
  RETI and WFI.

Not built yet, and listed in doc/known_issues.rst: the I-cache, D-cache, MPU,
DMA and debug unit, and the commands that need them.

## Documents

doc/isa.rst (instruction set), doc/interface.rst (ports, address map,
registers, resets), doc/mailbox.rst (commands), doc/microarchitecture.rst with
the unit notes doc/uarch_*.rst and doc/future_units.rst (rules for the units
not built yet), doc/assembler.rst, doc/verification.rst (test plan and
results), doc/model_checking.rst (Murphi models), doc/implementation.rst
(synthesis and timing), doc/design_review.rst and doc/known_issues.rst.
include/mz_regs.h is the C register header.

## Running

The tools are Verilator 5.052, slang, Yosys, Python 3 with NumPy and a C
compiler. The test command is

    make test

`make test TEST=fir64 SEED=3` runs one program in lockstep with the C model.
`make lint` runs Verilator -Wall and slang, `make elab` checks the elaborated
design in Yosys, `make model` runs the Murphi models (needs rumur), `make
synth` synthesizes for ASAP7, and `make mutants` runs the mutation table.

## Results

Measured with the commands named, on the RTL as it stands.

| Figure | Target | Measured | Command |
|---|---|---|---|
| 64-tap FIR, 1,024 samples | >= 2.5 MACs/cycle, <= 26,215 cycles | 3.49 MACs/cycle, 18,755 cycles | `make test TEST=fir64` |
| straight-line compressed code from ITCM | 1 bundle/cycle | 1.000 bundles/cycle | `make test TEST=straight` |
| correctly predicted taken branch | <= 1 cycle | 0.50 cycles on average | `make test TEST=branch_cost` |
| call and return from two call sites | <= 1 cycle | 0.00 cycles | `make test TEST=call_return` |
| loop back edge, bodies of 1 to 6 bundles, nested | no bubble | 0.000 cycles | `make test TEST=loop_cost` |
| 64-point IMDCT kernel | none | 2,177 cycles | `make test TEST=imdct` |
| interrupt latency | <= 16 cycles | 7 cycles from irq_i, 9 from a doorbell write, in every case of the test | `make test TEST=irq_latency` |
| playback slowdown during an overlay load | <= 5% | not measured, no DMA | |
| worst setup slack at the slow corner, before layout | >= 0 at 2.78 ns | see doc/implementation.rst | `make synth` |

The lockstep suite, the unit tests and the mutation table are described in
doc/verification.rst, and the known issues in doc/known_issues.rst.
