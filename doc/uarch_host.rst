Host port microarchitecture
===========================

mz_host connects the AP to the DSP. It contains the 64-bit AXI4 slave, the
host register block with the mailbox, core control and the command sequencer.
TCM traffic leaves through the 128-bit system port to mz_sys_arb, and region
state changes go to mz_tcm.

==================  ================================================================
Module              Contents
==================  ================================================================
mz_host             write and read sides, system-port queue, registers, sequencer
mz_host_axi_wr      AW and W queues, beat walk, decode stage, ITCM pair merge, B
mz_host_axi_rd      AR queue, beat walk, decode stage, R
mz_host_beat        address of each beat of an INCR, WRAP or FIXED burst
mz_host_decode      target and ITCM region of one address
mz_host_fifo        small flop FIFO with a registered ready
mz_host_ring        in-order completion ring of either side, payload as a type parameter
mz_host_regs        host registers, doorbells, message words, core-side view
mz_host_seq         core control and the command state machine
==================  ================================================================

Ports
-----

================== ===== ============================ ====================================
Port               Dir   Type                         Use
================== ===== ============================ ====================================
host_req_i         in    axi_req_t                    AXI4 slave requests
host_rsp_o         out   axi_rsp_t                    AXI4 slave responses
sys_req_o          out   sys_req_t                    system port, requester 0 of mz_sys_arb
sys_rsp_i          in    sys_rsp_t
creg_req_i         in    creg_req_t                   core-local register bus
creg_rsp_o         out   creg_rsp_t                   answered in the cycle of the request
region_set_o       out   logic                        pulse, new state for one region
region_set_idx_o   out   logic [2:0]
region_set_state_o out   mz_region_state_e
region_state_i     in    mz_region_state_e [4:0]      from mz_tcm
boot_o             out   logic                        pulse, start the core at boot_pc_o
boot_pc_o          out   addr_t
quiesce_o          out   logic                        core-reset sequence running
core_idle_i        in    logic
core_rst_no        out   logic                        core-domain reset, from a flop
committed_pc_i     in    addr_t
core_running_i     in    logic
core_wfi_i         in    logic
flush_region_o     out   logic                        pulse, OVL_COMMIT fetch drop
flush_region_idx_o out   logic [2:0]
a2d_pending_o      out   logic [15:0]                 interrupt sources 0 to 15
cmd_ended_o        out   logic                        pulse, interrupt source 27
ap_irq_o           out   logic
dma_cmd_o          out   mz_dma_cmd_t                 overlay start and abort to mz_dma
dma_state_i        in    mz_dma_state_t               channel busy and end results
dma_status_i       in    word_t [7:0]                 STATUS of every channel, for DMA_STATUS
dma_bytes_i        in    word_t [7:0]                 BYTES of every channel, for DMA_BYTES
itcm_ways_o        out   logic [1:0]                  converted I-cache ways, to mz_tcm and mz_icache
icache_inval_o     out   mz_cache_range_t             OVL_COMMIT invalidate of the overlay source
inval_done_i       in    logic                        pulse, the invalidate and its refetch are done
release_ways_o     out   logic [3:0]                  REPART, the ways that change
release_done_i     in    logic                        the released ways hold no line
core_halted_i      in    logic                        CORE_STATUS.HALTED, from the core
mpu_req_o          out   hreg_req_t                   host register lanes of block 0x2000
mpu_rsp_i          in    hreg_rsp_t                   answered in the cycle of the request
mpu_switch_req_o   out   logic                        MPU_COMMIT waits for the switch
mpu_switch_set_o   out   logic                        the set named by ARG0
mpu_switch_done_i  in    logic                        pulse, the set is active
================== ===== ============================ ====================================

The type parameters default to the mz_pkg structs.

Write side
----------

AW and W are taken into two-entry queues. Their ready outputs are flops that
reset to 0 and are set when the queue will have room in the next cycle. No
transfer is taken while rst_ni is low, and one offered in the first cycle after
release is taken at the first edge after the readies rise. W may run ahead of
AW.

The beat walker takes the head burst and the head W beat and makes one beat per
cycle. Only the page offset of the address moves, because an AXI burst cannot
cross 4 KB, and the WRAP container mask is built from the length without an
adder. The target and region are decoded from the beat address and registered
with the beat.

The decode stage makes the checks on the live region state:

- no target, or region 4 past the converted size, is DECERR
- an ITCM region that is not LOADING is SLVERR
- a register beat is SLVERR when a lane with strobes is reserved or partially
  strobed, and then no lane is written

A beat that passes goes to the system port (ITCM, DTCM) or writes the registers
in this cycle. Each beat, or merged pair, enters an eight-entry completion ring
in burst order. Local results are complete on entry, and system-port writes
complete when their response returns. The ring head drains one entry per cycle
and folds the responses of the burst, DECERR over SLVERR over OKAY. The last
entry of a burst loads the B register. The system-port response code is folded
in as well, which lets mz_tcm add errors of its own.

The low half of an aligned 64-bit pair of an INCR or WRAP burst waits in a hold
register for the next beat, which is always the upper half of the same row.
The pair leaves as one row write with both strobe bytes, a full-row write when
both beats are fully strobed. The pair keeps the check made on its low half.
Any other ITCM beat leaves as a row request with the strobes in its half,
and mz_tcm does the read-modify-write.

Read side
---------

AR uses the same queue, walker and decode stage. A register beat reads both
lanes in the decode stage and is complete on entry. A TCM beat asks for the row
and keeps which half it wants. Only the lanes that the beat transfers (from its
address to the end of its size container) are checked against reserved
offsets. The ring head loads the R register when R is free or taken in the same
cycle.

Both rings return responses in order across IDs, which AXI allows.

System port
-----------

The two sides share a two-entry request queue with a registered ready. When
both have a request in the same cycle they alternate. Each queued request
pushes a tag (read or write, ring index) into an eight-entry tag queue, popped
by each response. At most eight requests are in flight, and a response
finds its ring entry without a search. sys_req_o is driven from the queue
head and holds until gnt.

With the system port granting in each cycle, reads and writes run at one beat
per cycle each when one of them goes to the registers. TCM reads and writes
together share the one request per cycle of the system port.

Registers
---------

The registers are given in Interface specification (Host registers),
including the read-only and W1S behaviour, the bits that BOOT_PC, OVL_CH, CMD
and D2A_IRQ_EN keep, and a doorbell set and cleared in one cycle. A 64-bit
beat writes the register of each lane that has strobes. The core-side bus is
combinational and sees only the registers the core column allows.

The host port adds these rules:

- D2A_SET is reserved for the host (SLVERR).
- The core reads A2D_PENDING. A core access to an offset the core column marks
  "--" returns err.
- Register beats at 0x2000 to 0x2FFF are passed to the MPU on mpu_req_o
  instead of the host registers, with the same lanes, strobes and error
  rules. The interrupt, cache control and DMA blocks are core-local only, and
  all other offsets from 0x1000 up are SLVERR.
- A write lane with no strobes is not checked. A register beat with no strobes
  is OKAY, while an ITCM beat with no strobes to a SEALED region is still SLVERR.

Core control
------------

=========  ===============================================  =======================
State      Meaning                                          Leaves on
=========  ===============================================  =======================
Held       after the system reset or the reset sequence     RUN, RESET
Running    boot_o was pulsed with BOOT_PC                   RESET
Quiesce    quiesce_o high, waiting for core_idle_i          core_idle_i
Reset      core_rst_no low for four cycles                  count done, to Held
=========  ===============================================  =======================

CORE_CTRL.RUN reads 1 in Running and RESET reads 1 in Quiesce and Reset. RUN
outside Held is ignored. When RUN and RESET are written together, RESET wins.
CORE_STATUS.RUNNING and WFI are signals of the core, and RESETTING is
Quiesce or Reset. HALTED comes from the core (core_halted_i) and means a
debugger halt only. A core in Held therefore reads 0 in all CORE_STATUS bits.
We hold the core reset for four cycles rather than one, which costs nothing
and leaves margin for the reset tree of the core domain.

Command sequencer
-----------------

A write to CMD while BUSY is clear latches the code, sets BUSY and clears DONE,
REFUSED and ERR. Because the arguments are read in the next cycle, a beat that
writes CMD and ARG0 together starts the command with the new ARG0. A write while
BUSY is set only sets REFUSED.

The step that ends a command clears BUSY and sets DONE and ERR at one edge. A
flop set at that edge drives ``cmd_ended_o`` for one cycle, the first in which
DONE reads 1, and mz_irq sees it as a rising edge of source 27. Each command
that ends gives one edge, and a refused write gives none.

==============  ============================================================
State           Action
==============  ============================================================
Idle            wait for a CMD write
Check           check the arguments and end, or go on with the steps of the command
Seal            region_set_o to SEALED
SealWait        wait until mz_tcm shows SEALED
Flush           flush_region_o
Invalidate      icache_inval_o over the source of the last OVL_LOAD, wait for
                inval_done_i, skipped when that load had len 0
Live            region_set_o to LIVE
LiveWait        wait for LIVE, then end with OK
LoadSet         OVL_LOAD, region_set_o to LOADING
LoadWait        wait until mz_tcm shows LOADING
LoadFlush       flush_region_o
LoadStart       overlay start to the DMA, end with OK or BUSY
TransferWait    OVL_COMMIT, wait while the transfer of the region is open
Abort           DMA_ABORT, abort request to the DMA
AbortWait       wait until the channel is idle, then end with OK
RepartRelease   REPART, release_ways_o, wait for release_done_i
RepartFlush     flush_region_o for region 4
RepartSet       new way count, region_set_o to LOADING, end with OK
MpuWait         MPU_COMMIT, mpu_switch_req_o, end with OK at mpu_switch_done_i
==============  ============================================================

Once its checks pass, each command leaves Check as follows:

- OVL_COMMIT goes to Seal for a LOADING region, to Flush for a SEALED one and
  to TransferWait for a region whose transfer is still open.
- OVL_LOAD goes to LoadSet, DMA_ABORT to Abort and MPU_COMMIT to MpuWait.
- REPART goes to RepartRelease when the count changes. A REPART to the
  current count ends in Check with OK.

The Check state applies these rules:

- A region argument above 4, or 4 while ITCM_WAYS is 0, is BAD_ARG.
- REGION_IN_USE is checked only while the core is Running or in Quiesce,
  because a held core has no committed PC.
- OVL_COMMIT of a LIVE region ends with REGION_STATE.
- OVL_LOAD accepts len 0.

A host write that passed its check before the seal can still be on its way to
mz_tcm. mz_tcm checks the region state again at its grant and answers SLVERR,
which the write side folds into B. Nothing lands in a SEALED region, and the
commit does not wait for host writes.

release_ways_o stays set through RepartSet, and no fill is aimed at a changing
way before the new count is in force.

While quiesce_o is high, mpu_switch_req_o is held low and a done pulse is
ignored (MPU microarchitecture, Set switch).

A separate tracker follows the overlay transfer after OVL_LOAD has ended. It
holds the region and channel of the open transfer (``ovl_open_q``,
``ovl_region_q``, ``ovl_channel_q``) and the result of the last transfer per
region. When the channel ends with DONE the tracker asks mz_tcm to seal the
region, in a cycle in which no command state drives ``region_set_o``, and
closes the transfer once the region reads SEALED. ERROR or ABORTED close it at
once and record TRANSFER or ABORTED for the next OVL_COMMIT. A CMD write of
DMA_ABORT in TransferWait is not refused. The sequencer sends the abort for the
channel in ARG0 in the next cycle and stays in TransferWait.

Core reset
----------

Nothing behind the host port is in the core domain. The TCMs, the register block
and the converted-way count that decodes region 4 are all reset only by the
system reset. Host accesses therefore go on through the core-reset sequence with
their normal results.

Verification
------------

The unit testbench drives random bursts of all types, sizes and lengths with
random strobes, random valid gaps and long ready-low stretches on B and R,
against a reference model written from Interface specification. A behavioural
model of mz_tcm grants at a random rate and answers in order after a random
latency. Reads and writes run in parallel, and a burst waits only while it
overlaps an open burst of the other kind. The TCM contents are compared byte
for byte after each phase. The directed phases include:

- boot through region 0, OVL_COMMIT and RUN
- the error codes BAD_COMMAND, BAD_ARG, REGION_STATE, REGION_IN_USE and
  ABORTED, and a command refused while another runs
- REPART to each way count, and MPU_COMMIT, against stand-ins for the I-cache
  way release and invalidate and for the MPU set switch
- the merge rule on ITCM row writes
- the mailbox from both sides, and a doorbell set while the core clears it
- one cmd_ended_o pulse for each command that ends and none for a refused write
- the core-reset sequence with traffic running through it
- a system reset in mid-traffic, with transfers offered in the first cycle after
  release

The master changes its outputs only at clock edges, and each transfer is one
handshake. Besides the per-ID checks, the testbench counts the handshakes on
each channel. RVALID with no beat owed, or BVALID with no AW and last W
unanswered, fails in the cycle it is seen, and the counts must balance at the
end. One directed phase sends single-beat register and DTCM reads and writes
back to back with BREADY and RREADY low in the cycle after each handshake, and
new AR and AW requests arrive while a response waits. CORE_STATUS is also
checked for 0 after power-on, after the system reset and after the core-reset
sequence.

``make -f dv/unit/host/host.mk test-host`` runs seeds 1 to 3 with 3,000 random
bursts per side and phase.

========================================  ===========================================
Result (seeds 1 to 3)                     Value
========================================  ===========================================
write and read bursts checked per seed    4,880 to 4,884 and 4,919 to 4,933
B responses, seed 1                       OKAY 3,424, SLVERR 608, DECERR 848
R beats, seed 1                           OKAY 29,271, SLVERR 6,565, DECERR 5,948
system-port errors passed on, per seed    154 to 216 requests
parallel DTCM writes and register reads   1,024 beats in 520 cycles
directed phase, per seed                  308 ready drops after a handshake, 58 to
                                          64 requests taken while a response waits
commands ended, per seed                  29, with 29 cmd_ended_o pulses
transfers offered at reset release        accepted at the first edge after the
                                          readies rise
========================================  ===========================================

The system-port model answers SLVERR for the DTCM rows at 0x0010_0F00 to
0x0010_0F3F, and the folding of port errors into R and B is checked on both
sides.

The unit testbench does not cover the following:

- host writes into a region while OVL_COMMIT seals it
- an overlay transfer that ends with DONE or ERROR, and the codes BUSY and
  TRANSFER, because the DMA stand-in keeps a started channel busy until
  DMA_ABORT. The lockstep tests ``dma_overlay`` and ``dma_abort_commit`` run
  real transfers and end commands with both codes.
- the MPU registers, which the stand-in answers as reserved offsets
