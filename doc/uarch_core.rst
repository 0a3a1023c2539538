Core pipeline
=============

The core issues one bundle of up to three operations per cycle and keeps it
whole from decode to write-back. mz_issue decodes the bundle, reads the register
files and decides whether it issues. mz_exu carries the operands of the three
slots through EX1 to EX3 and owns the bypass network. The bundle commits or traps
at the end of EX2, and its register writes land at the end of EX3. mz_core
connects mz_fetch, mz_issue, mz_exu and mz_lsu by name.

Stages
------

=====  ===================================================================
Stage  Work
=====  ===================================================================
DE     decode of three slots, immediate fusion, bundle rules, register read,
       scoreboard, bypass into the operand registers, issue of the whole
       bundle or nothing
EX1    ALU, shifter and immediate results, branch resolution, memory
       operations to the LSU, multiplier and DMAC stage 1
EX2    load data, 32x32 product, MFC read, commit point at the end
EX3    DMAC result, write-back of all results, retire record out
=====  ===================================================================

Control (valid bits, decoded operations, bundle fields) lives in mz_issue and
data lives in mz_exu. mz_exu keeps no valid bits. It registers operands,
results, the branch outcome and the tags of late accumulators, and it reads the
stage control of mz_issue.

Decode
------

Each slot has an instance of mz_decode, which applies the slot-unit table, the
reserved encodings, the zero fields and the pair rules of Instruction set.
mz_issue adds the bundle rules, which cover double data and immediate writes,
one address generator named twice, and an MTC into an address generator that a
memory operation of the bundle names. The overflow flag of the aligner and the
fetch cause come with the bundle.

We let a bundle with a fetch cause or an illegal flag issue, but with all
operations cleared. It therefore writes nothing, forwards nothing and sends
nothing to the LSU, and its cause is raised at commit. This also keeps the
bypass selects one-hot, because only legal bundles have writers in flight.

Fused immediates read i0 to i3 through a small bypass from the LIH and MTI
operations in EX1 and EX2. Because the immediate registers are written at
commit, no older write can be further away than EX2.

Register file and read ports
----------------------------

The data register file is 32 flops of 32 bits with nine read ports and three
write ports. A port reads or writes one register or an aligned pair. Each slot
owns ports A, B and C.

===========================  ==============  ===========  ==============
Operation                    Port A          Port B       Port C
===========================  ==============  ===========  ==============
ALU, shifts, compares        ra              rb           --
immediate ALU, loads         ra              (K)          --
stores, base plus K          ra              (K)          rd or pair rd
AGM store                    --              --           rd or pair rd
MUL                          ra              rb           --
DMAC                         pair ra         rb           rd (accumulator)
DMUL                         ra              rb           rc
FSR, FSL                     pair ra         rb           --
FSRI, FSLI                   pair ra         --           --
CLS, EXTS, EXTU              ra              --           --
INS                          ra              --           rd
BR                           ra              rb           --
JR, CALLR, MTC, MTI, LOOP r  ra              --           --
RET                          r31             --           --
MOVI, MFI, CALL, CALLR link  --              (value)      --
===========================  ==============  ===========  ==============

Operand B takes the immediate in place of a register where the operation has
one. MOVI, MFI and the link value of CALL and CALLR travel in operand B and come
out unchanged in EX1 and forward like an ALU result.

Bypass and scoreboard
---------------------

The operand registers at the start of EX1 are loaded from the register file or
from any of the nine writers in EX1, EX2 and EX3. Each 32-bit half of a port
chooses its writer separately, and the two halves of a pair can come from
different bundles. The youngest writer wins, and when no writer matches the
register file provides the value. The selects are computed from registered state
only, and the late data passes an AND-OR and one 2:1 multiplexer.

=================================  =========================  =======
Result                             Forwarded from             Latency
=================================  =========================  =======
ALU, complex shift, MOVI, MFI,     EX1                        1
link
load, MUL, MFC                     EX2                        2
DMAC, DMUL                         EX3                        3
DMAC accumulator of a DMAC         late catch-up, see below   1
=================================  =========================  =======

DE stalls only while a used half has its youngest writer in a stage that cannot
supply it yet. Each issued bundle gets a two-bit tag. Where a DMAC reads its
accumulator and the youngest writer is a DMAC in EX1 or EX2, the bundle issues
with the tag and slot of the producer instead of stalling. When the producer
passes EX3, its result is copied into the waiting accumulator register, in EX1
or EX2, held or not. The producer is at least one stage ahead, and the copy
therefore happens before the consumer enters EX3. An assertion checks this.

Stalls, holds and flushes
-------------------------

==========================  ===================================================
Event                       Effect
==========================  ===================================================
operand not ready           DE waits, EX1 gets a bubble
LSU ex2_hold_o              EX2, EX1 and DE keep their bundles, EX3 gets a
                            bubble
WFI committed               DE issues nothing until irq_pending_i
interrupt entry             DE, EX1 and EX2 are cleared, held or not, the LSU
                            gets flush_i
quiesce_i                   DE issues nothing, the pipeline drains
branch mispredict in EX1    DE and fetch are cleared, EX1 and EX2 continue
commit-stage redirect       DE and EX1 are cleared, the LSU gets flush_i
==========================  ===================================================

Each hold comes from a register. ex2_hold_o is a flop in the LSU, and the stall
is computed from the DE and stage registers. The LSU also keeps a copy of the
AG number and ``use_ag`` of both memory slots, which mz_core takes from the
decoded operations of slots 1 and 2. The copy is loaded whenever ex2_hold_o is
low, as the EX1 operation register is, so any other condition for loading EX1
must reach the copy as well. The ``bundle_ready_o`` output to fetch leaves out
the flushes of the same cycle, because fetch drops everything it holds then.

Branches
--------

BR, J, CALL, JR, CALLR and RET are resolved in EX1 of slot 2. The bundle is
correctly predicted when the outcome equals pred_taken and, where taken, the
target equals pred_target. Otherwise a RedirBranch redirect goes out with the
target or the fall-through address, and DE is cleared. A bundle that fetch
predicted taken but that takes no transfer may be a loop back edge, which only
the committed loop registers can confirm. EX1 therefore leaves it to EX2 when
slot 2 holds no branch or a branch whose target differs from pred_target. A
not-taken branch whose target equals pred_target was a BTB prediction and is
corrected in EX1.

Resolution and the mz_bp_update_t record are produced in the first cycle the
bundle spends in EX1, so a bundle held in EX1 reports once.

Commit
------

The commit decision uses the EX2 stage registers and the LSU causes. Fetch causes
come first, then ILLEGAL, then slot 1 and slot 2 in order. Slot 0 cannot fault.
In slot 2 a memory cause and a system cause (PRIVILEGE, TRAP, BREAKPOINT) cannot
meet, because the slot holds one operation.

A trapping bundle writes nothing, sets EPC, CAUSE, FADDR, TSTATUS and STATUS,
and redirects to VBASE + 0x400. A committing bundle moves to EX3, writes the
immediate registers and control registers, tells the LSU (commit_i) and may
redirect:

=======================  ==========================  =========================
Operation                Next PC                     Why a redirect
=======================  ==========================  =========================
RTE                      EPC                         transfer at commit
LOOP with count 0        LEn                         body skipped
loop back edge           LSn                         fetch went elsewhere
loop exit                fall-through                fetch predicted LSn
MTC, ISYNC               fall-through                younger bundles refetched
WFI                      fall-through                refetch, then issue waits
RETI                     saved PC of the level       transfer at commit
=======================  ==========================  =========================

An interrupt entry takes precedence over a trap and a commit. The bundle in EX2
is dropped instead (Interrupt controller).

Two requests from outside redirect at the next bundle boundary without a
bundle of their own. An MPU switch waits for a bundle that commits or traps,
or for an empty EX2. A refetch after an I-cache range invalidate
(``refetch_req_i``) is also taken at an interrupt entry. Both redirect to the
next PC, and all younger bundles are fetched again. ``refetch_done_o`` answers
the refetch in the cycle after the redirect. A core that is not running gets
no redirect, and the answer follows the request by one cycle.

We read the control registers for MFC in EX2. MFC needs no drain stall and
forwards like a load, because all older bundles have committed by then. AGBREV
and the address generator registers come from the committed copies in the LSU.

The loop check follows Instruction set (Zero-overhead loops) with the values
from before the bundle. A bundle that writes loop n (LOOPn, or MTC to LSn, LEn
or LCn) skips the check of loop n, including its decrement.

Fetch predicts back edges from its copy of the loops. The next PC is therefore
compared with the address fetch went on to. That is the branch target for a
taken transfer, pred_target for a bundle that EX1 left to EX2 by the rule above,
and the fall-through address otherwise. A bundle redirects only where they
differ. A correctly predicted back edge thus costs nothing, and a wrong one is
repaired like a mispredict, from EX2. The comparison decides only the
redirect, and the loop registers and the retire record do not depend on it.

The loop check, the next PC without a transfer, the end address of a LOOP and
the comparisons of both PCs with the fetch address are formed while the
bundle is in EX1, against the loop registers it will meet in EX2, and are
registered with it. In EX2 the branch outcome and the register count of a
LOOP, which arrive late from mz_exu, only select among them.

Each commit redirect carries the loop registers after the redirecting bundle
to fetch, and an EX1 redirect carries the loop counts that came with the
branch bundle from fetch (``mz_bundle_t.loop``, kept in ``mz_issue_info_t``).
A LOOP with a register count that commits without a redirect sends its count
to fetch one cycle later on ``mz_loop_reg_count_t``, from the loop registers.
The rules are given in Fetch microarchitecture (Loop state after a redirect).

The commit point is split into the modules below. mz_commit instantiates the
other two and connects them by name.

================  ==============================================================
Module            Contents
================  ==============================================================
mz_commit         causes, commit decision, next PC, flush and redirect, interrupt
                  entry, MPU switch and refetch, control registers other than
                  the loop registers, MTC and MFC, WFI, committed PC, retire
                  record
mz_commit_loop    loop registers, the loop plan formed in EX1, the fetch form of
                  the counts and the loop state sent to fetch
mz_commit_debug   breakpoint and watchpoint compares, halt, resume and step
================  ==============================================================

Control registers
-----------------

=========================  =========================================
Register                   Bits kept on MTC
=========================  =========================================
STATUS, TSTATUS            1:0
EPC, LS0, LE0, LS1, LE1    31:2
CAUSE                      12:8, 6:0
VBASE                      31:11
AGBREV                     7:0 (held in the LSU)
FADDR, LC0, LC1, AG        31:0
ILEVEL                     read only, the running level from mz_irq
=========================  =========================================

Retire record
-------------

The record of a bundle leaves one cycle after its commit decision, while a
committed bundle sits in EX3, so DMAC results are in it. The record of a
trapped bundle leaves in the same position with all write enables clear. The
raw words come from the aligner (``mz_bundle_t.word``), and a bundle with a
fetch cause reports zero words.

Ports of mz_core
----------------

==================  =====  ================================================
Port                Dir    Use
==================  =====  ================================================
boot_i, boot_pc_i   in     RedirBoot to boot_pc_i, sets running_o
quiesce_i           in     stop issue for the core-reset sequence
idle_o              out    EX1 to EX3 empty, no record pending, store buffer
                           empty, and quiescing or not started
running_o, wfi_o    out    CORE_STATUS bits
committed_pc_o      out    next PC after the last committed or trapped bundle
irq_pending_i       in     a source can be taken (IE not applied), ends a
                           WFI wait
irq_req_i           in     candidate source, running level, saved PC and
                           STATUS of the running level
irq_ack_o           out    entry taken, or RETI committed with a level
retire_o            out    one mz_retire_t per committed or trapped bundle
                           and per interrupt entry
mpu_region_i        in     active MPU set, for the fetch and data checks
mpu_switch_req_i    in     MPU_COMMIT waits for a bundle boundary
mpu_switch_o        out    the commit stage switches the set in this cycle
refetch_req_i       in     an I-cache invalidate waits for a bundle boundary
refetch_done_o      out    pulse, younger bundles were dropped and fetch
                           redirected
dbg_i               in     run control, breakpoints and register access from
                           mz_debug
dbg_o               out    halt state, debug events, DPC, register data and
                           counter events
==================  =====  ================================================

The fetch, DTCM and register ports pass through to mz_fetch and mz_lsu, and their
types are parameters of mz_core.

Known issues
------------

- A back edge that fetch did not predict, and a loop exit that it did, are
  repaired from EX2 at about five cycles. The cases in which fetch still lacks
  a register count are listed in Known issues (Weaknesses of the design).

Verification
------------

The core runs in lockstep with the reference model in all tests of the suite
(Verification). ``make test-core`` runs the short subset in
dv/tests/core_smoke.txt, which the mutants of the core pipeline also use: the
instruction class tests, dr6_store_load, dr7_ag_branch, straight, random seeds
1 to 3, call_return and loop_cost.

All 17 runs of ``make test-core`` pass on the RTL of this release, including
isa_traps with its overflowing bundle, whose retire record carries the raw
words. The throughput figures of straight, call_return and loop_cost are
given with the others in the README (Results).

Synthesis
---------

The figures of ``make synth UNIT=mz_core`` are given in Implementation
(Results).
