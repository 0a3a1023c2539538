DMA microarchitecture
=====================

mz_dma moves data between DRAM and the TCMs for eight channels. Each channel
runs a chain of linked 2D descriptors that it reads from the DTCM. DRAM is
reached through the DMA's own 128-bit AXI4 master and the TCMs through the
system port (requester SysSrcDma). Every byte passes through a buffer inside
the DMA, so neither side waits on the other within a burst.

==================  ================================================================
Module              Contents
==================  ================================================================
mz_dma              channel registers, burst arbiter, overlay and abort requests
mz_dma_chan         one channel: descriptor fetch, row and burst walk, status
mz_dma_buf          burst slots, data buffer, AXI master, system-port requests
==================  ================================================================

Ports
-----

==============  =====  ==================  ==============================================
Port            Dir    Type                Use
==============  =====  ==================  ==============================================
clk_i           in     logic
rst_ni          in     logic               system reset
creg_req_i      in     creg_req_t          core-local block 0x4000, one cycle
creg_rsp_o      out    creg_rsp_t
sys_req_o       out    sys_req_t           system port, requester SysSrcDma
sys_rsp_i       in     sys_rsp_t
axi_req_o       out    axi_req_t           dma_req_o of mz_dsp
axi_rsp_i       in     axi_rsp_t           dma_rsp_i of mz_dsp
cmd_i           in     mz_dma_cmd_t        overlay start and abort from mz_host_seq
state_o         out    mz_dma_state_t      channel busy, end and result to mz_host_seq
irq_o           out    logic [7:0]         channel interrupts, sources 16 to 23
==============  =====  ==================  ==============================================

The DMA is in the system reset domain only. A core reset leaves every channel
running.

Descriptors and registers
-------------------------

The descriptor format, the channel registers and the error codes are given in
the interface specification (DMA channel registers). A channel reads its
descriptor as two system-port rows into its own registers and checks it before
it issues any burst.

Bursts
------

A channel cuts each row into bursts of up to 8 beats of 16 bytes (INCR, AxSIZE
4, full strobes). A burst ends at the end of its row and at a 4 KB boundary of
its DRAM address, so it never crosses 4 KB. The AXI ID is the channel number,
AxCACHE is 0011 and AxPROT, AxLOCK are zero. Requests of one channel, and the
data they carry, stay in transfer order.

The buffer has four slots of eight beats. A burst takes a free slot when it is
issued and holds it until it is done, so at most four bursts are in flight,
reads and writes together, and R data never waits for space.

- A read burst issues AR at once. Beats go into the slot as they arrive and
  leave as system-port writes in order, so DRAM latency overlaps the TCM side.
  The slot is free when every beat has arrived and every write has been
  answered.
- A write burst reads its rows from the DTCM through the system port into the
  slot. Only when the whole burst is in the slot does it issue AW, and W follows
  at up to one beat per cycle in AW order. The slot is free at its B response.

A channel asks for its next burst while it has rows left. The arbiter takes one
burst per cycle from the channels in round-robin order, where a slot is free
and, for a read, the AR register is free. Descriptor reads, rows to write and
rows to read share the one system-port request register in round-robin order,
and the request is held until granted. Responses come back in order and are
routed by a four-entry tag queue.

The buffer is 32 rows of 128 bits in flops rather than a macro, because it is
written by R and by system-port responses and read for system-port writes and
W in the same cycle.

Bandwidth
---------

At 360 MHz, eight channels of 480-sample frames of 32-bit samples at 48 kHz move
8 x 1,920 bytes per 10 ms frame. That is 960 system-port rows and 16 descriptor
rows per 3.6 million cycles, under 0.03 % of the system port, and 960 beats in
120 bursts on the AXI master, under 0.03 % of its data bus. With four bursts
outstanding the DMA sustains up to 32 beats per DRAM round trip, so a 1,920-byte
frame lands in about 400 cycles at a DRAM latency of 100 cycles.

Abort
-----

ABORT in CTRL or DMA_ABORT stops a busy channel. It fetches no more
descriptors and issues no new burst. Its AXI transactions finish on the bus:

- R beats of the channel that arrive after the abort are taken and dropped.
- A row whose system-port write is already in the request register lands, and
  no later row does.
- A write burst whose AW has been issued is sent in full. One that has not is
  dropped with its buffered rows.

The channel waits for every R last, B and system-port response of its own, then
clears BUSY and sets ABORTED. It raises no interrupt, and the other channels
and their slots are untouched. DMA_ABORT on an idle channel ends at once.

Which bytes landed follows from the order rule. The rows of earlier
descriptors have all landed. Of the current descriptor, the landed bytes form a
prefix of the transfer in row order, and BYTES gives its length.

Errors
------

A response that is not OKAY stops the channel as an abort does, except that
the channel ends with ERROR, the error code and its interrupt. The other
channels go on. After a read error the landed bytes are a prefix as above and
BYTES gives its length. After a write or TCM error, BYTES counts the bursts or
rows answered OKAY, and the failing burst may have written part of its bytes
in DRAM. A bad descriptor is found before any of its bursts is issued.

Overlay loads
-------------

OVL_LOAD starts channel OVL_CH with a descriptor held in the channel itself,
not read from the DTCM: SRC is ``src``, DST the region base, one row of ``len``
bytes, LAST set and IRQ clear. DESC keeps its old value. The channel then runs
like any other, and ``state_o`` tells mz_host_seq when it ends and whether it
ended with DONE, ERROR or ABORTED. The region becomes SEALED on DONE, which
means the channel wrote exactly ``len`` bytes with OKAY. The start is refused
when the channel is busy, which a core START can cause between the command's
check and its start, and the command then ends with BUSY.

=================  ====================================================================
mz_dma_cmd_t       Meaning
=================  ====================================================================
ovl_start          pulse, start channel ovl_channel with the overlay descriptor
ovl_channel        channel, OVL_CH
ovl_src            DRAM source
ovl_dst            region base
ovl_len            length in bytes, a multiple of 16
abort_request      pulse, abort channel abort_channel
abort_channel      channel
=================  ====================================================================

=================  ====================================================================
mz_dma_state_t     Meaning
=================  ====================================================================
ovl_taken          the overlay start of this cycle was taken
busy               BUSY of every channel
done, error,       DONE, ERROR and ABORTED of every channel, valid while its BUSY is
aborted            clear
=================  ====================================================================

Writes into the ITCM
--------------------

Every system-port write into the ITCM appears on ``trace_o.itcm_write`` with
its source, address, data and byte enables, in the cycle after its grant and
in order with the retire records and DTCM writes. The testbench applies the
records with source SysSrcDma to the model, and AP writes keep their own path.
Code in a region that is not LIVE cannot be fetched, so the exact cycle matters
only for ordering against later writes.

DMA writes into the DTCM appear on ``trace_o.sys_write`` like any other
system-port write. Core loads from the DMA block return values that depend on
DRAM timing, so the model takes them from the retire record rather than
predicting them, and core stores to the block have no effect in the model
beyond their retire record.

Where requests meet
-------------------

=============================================  ==========================================
Case                                           Outcome
=============================================  ==========================================
core START and OVL_LOAD on OVL_CH              whichever reaches the channel first runs,
                                               the other is ignored or ends with BUSY
ABORT and START in one write                   abort
abort while a row waits for the system port    the row lands, BYTES counts it
abort while a write burst waits for AW         the burst is dropped
DMA writes into a region OVL_COMMIT seals      SLVERR, the channel ends with ERROR TCM
two channels on one DTCM bank                  round robin at the burst arbiter, then
                                               the system port's own bound
=============================================  ==========================================

Verification
------------

The unit testbench (``make test-dma``) runs random chains on all eight channels
against a behavioural model of the descriptors, with an AXI memory that has
random latency, reordering across IDs, backpressure on every channel and
injected errors, and a system-port responder with random grants. It checks
every destination byte, STATUS, BYTES and COUNT of every channel, the prefix
rule after random aborts, the AXI rules (4 KB, ID, W after AW, WLAST) and that
no write burst starts before its data is buffered. The top-level test
``overlay_playback`` runs a playback kernel on ping-pong frames alone and with
an OVL_LOAD of 32 KB and OVL_COMMIT into another region, and fails when the
slowdown passes 5 %.
