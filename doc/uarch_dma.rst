DMA microarchitecture
=====================

mz_dma moves data between DRAM and the TCMs for N channels, where N is
``Cfg.dma_channels`` and eight in the default build. Each channel runs a chain
of linked 2D descriptors that it reads from the DTCM. DRAM is reached through
a 128-bit AXI4 master of the DMA and the TCMs through the system port
(requester SysSrcDma). All data passes through a buffer inside the DMA, and
neither side waits on the other within a burst.

==================  ================================================================
Module              Contents
==================  ================================================================
mz_dma              channel registers, burst arbiter, overlay and abort requests
mz_dma_chan         one channel, with descriptor fetch, row and burst walk, status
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
status_o        out    word_t [N-1:0]      STATUS of every channel, to the host registers
bytes_o         out    word_t [N-1:0]      BYTES of every channel, to the host registers
irq_o           out    logic [N-1:0]       channel interrupts, sources 16 to 16 + N - 1
==============  =====  ==================  ==============================================

The DMA is in the system reset domain only. A core reset leaves the channels
running.

Descriptors and registers
-------------------------

The descriptor format, the channel registers and the error codes are given in
Interface specification (DMA channel registers). A channel reads its
descriptor as two system-port rows into its registers and checks it before it
issues any burst. A bad descriptor therefore moves no data, and DESC never
holds a misaligned address.

The DRAM-side row addresses form an affine sequence, so every row lies in DRAM
when the first and the last row do. We form the last row address, base +
(ROWS - 1) x STRIDE, in 34 bits, so that a wrap past 0xFFFF_FFFF or below 0
shows as an address outside DRAM. ROWS - 1 times the stride magnitude in
16-byte units is a 16 by 12 bit unsigned product. It is registered from the
descriptor registers, which settle at least a cycle before the check, and the
sign of the stride is applied in the add after the register. The check
therefore adds no cycle, and a burst needs no range test of its own.

Bursts
------

A channel cuts each row into bursts of up to 8 beats of 16 bytes (INCR, AxSIZE
4, full strobes). A burst ends at the end of its row and at a 4 KB boundary of
its DRAM address. The attributes and IDs on the master are given in Interface
specification (DMA master). Requests of one channel, and the data they carry,
stay in transfer order.

The buffer has four slots of eight beats. A burst takes a free slot when it is
issued and holds it until it is done. At most four bursts, reads and writes
together, are in flight, and R data does not wait for space.

- A read burst issues AR at once. Beats go into the slot as they arrive and
  leave as system-port writes in order, and DRAM latency overlaps the TCM
  side. The slot is free when all beats have arrived and all writes have been
  answered.
- A write burst reads its rows from the DTCM through the system port into the
  slot. Only when the whole burst is in the slot does it issue AW, and W follows
  at up to one beat per cycle in AW order. The slot is free at its B response.

A channel asks for its next burst while it has rows left. The arbiter takes one
burst per cycle from the channels in round-robin order, where a slot is free
and, for a read, the AR register is free. Descriptor reads, rows to write and
rows to read share the one system-port request register in round-robin order,
and the request is held until granted. Responses come back in order and are
routed by a four-entry tag queue. Buffered write bursts take AW in round-robin
order of their slots, and a slot waits for the older slots of the same
channel.

The buffer is 32 rows of 128 bits in flops rather than a macro, because it is
written by R and by system-port responses and read for system-port writes and
W in the same cycle.

Bandwidth
---------

At 360 MHz, eight channels of 480-sample frames of 32-bit samples at 48 kHz move
8 x 1,920 bytes per 10 ms frame. That is 960 system-port rows and 16 descriptor
rows per 3.6 million cycles, under 0.03 % of the system port, and 960 beats in
120 bursts on the AXI master, under 0.03 % of its data bus. Four bursts of
eight beats in flight give 32 beats per DRAM round trip. At a DRAM latency of
100 cycles a 1,920-byte frame needs about 400 cycles.

Abort
-----

ABORT in CTRL or DMA_ABORT stops a busy channel. The channel fetches no more
descriptors and issues no new burst, and its AXI transactions finish on the
bus:

- R beats of the channel that arrive after the abort are taken and dropped.
- A row whose system-port write is already in the request register lands, and
  no later row does.
- A write burst whose AW has been issued is sent in full. One that has not is
  dropped with its buffered rows.

The channel waits for the last R beats, the B responses and the system-port
responses still owed to it, then clears BUSY and sets ABORTED. It raises no
interrupt, and the other channels and their slots are untouched. DMA_ABORT on
an idle channel ends at once.

Which bytes landed follows from the order rule. The rows of earlier
descriptors have all landed. Of the current descriptor, the landed bytes form a
prefix of the transfer in row order, and BYTES gives its length. The one
exception is a write burst that was already on the bus and then fails. It
leaves a hole, and BYTES counts the bursts around it that were answered OKAY.
An abort that arrives in the cycle in which a descriptor would complete wins.
The channel then ends ABORTED with COUNT one short and BYTES equal to the full
descriptor.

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

OVL_LOAD starts channel OVL_CH with a descriptor that the channel builds
instead of reading it from the DTCM. The descriptor has SRC ``src``, DST the
region base, one row of ``len`` bytes, LAST set and IRQ clear. DESC keeps its
old value. The channel then runs like any other, and ``state_o`` tells
mz_host_seq when it ends and whether it ended with DONE, ERROR or ABORTED.
The region becomes SEALED on DONE, which means the channel wrote exactly
``len`` bytes with OKAY. The start is refused when the channel is busy, and
the command then ends with BUSY. A core START between the check of the command
and its start can cause this.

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

Each system-port write into the ITCM appears on ``trace_o.itcm_write`` with
its source, address, data and byte enables, in the cycle after its grant and
in order with the retire records and DTCM writes. The testbench applies the
records with source SysSrcDma to the model, and AP writes take a separate
path. Code in a region that is not LIVE cannot be fetched, and the cycle of
the write matters only for ordering against later writes.

DMA writes into the DTCM appear on ``trace_o.sys_write`` like any other
system-port write. Core loads from the DMA block return values that depend on
DRAM timing, so the testbench checks each of them against the values that
Interface specification (Reading the channel status) allows at that point.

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
                                               the bound of the system port
=============================================  ==========================================

Channel count
-------------

The channel count N must be a power of two from 2 to ``DmaChannels`` (8). It
sets the width of ``status_o``, ``bytes_o`` and ``irq_o``, the channel index of
the arbiters, the buffer tags and the AXI IDs, and the channel registers
decoded in block 0x4000 (32 bytes per channel, with everything above 32N
reserved). The channel fields of ``mz_dma_cmd_t`` and the vectors of
``mz_dma_state_t`` stay at ``DmaChannels`` because mz_host_seq reads them.
mz_dma drives the channels it does not build as idle, and an overlay start or
abort for such a channel is ignored.

The host window at 0x200 + 8n has room for ``DmaChannels`` channels, and N
cannot be larger. mz_dsp ties the window entries and interrupt sources of
channels that are not built to zero.

``MzDmaLayoutCfg`` in mz_pkg is the default configuration with two channels,
for a layout run of mz_dma on its own. The flow takes it as
``VERILOG_TOP_PARAMS = Cfg mz_pkg::MzDmaLayoutCfg``, and ``BufSlots 2`` can
be added to the same list. Most of the cells are in the shared burst buffer,
and two channels alone are still past the cell limit of one layout run
(Implementation, Layout).

==============================  =======  =====  ======================
Build of mz_dma                 Cells    Flops  Worst setup slack (WC)
==============================  =======  =====  ======================
8 channels, 4 slots (default)   69,471   7,767  717.5 ps
2 channels, 4 slots             48,888   5,617  778.1 ps
2 channels, 2 slots             28,759   3,358  819.7 ps
==============================  =======  =====  ======================

The figures are from ``make synth UNIT=mz_dma`` with the parameters in
``VERILOG_TOP_PARAMS``.

Verification
------------

The unit testbench ``dv/unit/dma/tb_dma.sv`` drives the channel registers and
the command port and keeps a model of the descriptors. It has an AXI memory
with random latency, reordering across IDs and backpressure on all channels, a
system-port responder with random grants, and DRAM rows that answer SLVERR
where a test places them. Destination rows start as the inverse of their
source, and each row can only read back as old or new. Each seed runs:

- register checks (reserved offsets, DESC alignment, a descriptor outside the
  DTCM, START with ABORT)
- 40 rounds of random chains of one to four descriptors on all eight channels,
  in both directions and into DTCM and ITCM, with rows that often start just
  below a 4 KB boundary and source strides that are sometimes negative. After
  the first four rounds, 15 % of descriptors carry a fault (a poisoned read or
  write row, a sealed ITCM target, a misaligned stride) and a quarter of the
  channels are aborted at a random time, by register or by the command port
- a ping-pong pair on channel 0 for eight frames of 1,920 bytes, with the
  testbench acting as the kernel, while channel 5 runs a chain
- overlay starts of 32 KB and 0 bytes, a refused second start, and an overlay
  aborted after a random delay
- four legal descriptors at the edges of DRAM, read and write, whose rows
  reach down to 0x8000_0000 with a negative stride or up to 0xFFFF_FFFF, all
  with LAST and a NEXT outside the DTCM. DESC must still hold the descriptor
  at the end

After each round the testbench checks STATUS, COUNT and BYTES of all channels
and all destination rows. Completed descriptors must have landed in full and
later ones not at all. For the current descriptor of an aborted channel or one
stopped by a read error, the landed rows must be a prefix whose length is
BYTES, and an aborted channel may write at most two rows into its TCM window
after the abort reaches it. The AXI checks test the 4 KB boundary, the ID
range, INCR of 16-byte beats with full strobes, WLAST, at most four bursts
outstanding, no W before its AW, and no pause in W once the AW of a burst is
taken. The last check holds only if the burst was buffered in full.

``make test-dma`` runs seeds 1 to 3. ``make test-dma-checks`` runs both builds
with ``+directed=1``, which adds these directed checks before the rounds:

- bad descriptors, read and write, with a later DRAM row below 0x8000_0000 or
  past 0xFFFF_FFFF, a row that starts in DRAM and ends past 0xFFFF_FFFF
  (0xFFFF_FFC0 with 128 bytes, 0xFFFF_FFF0 with 32), a stride of -0x8000 or
  0x7FF0 whose row 255 or 65,534 misses DRAM by 16 bytes, or NEXT bits 4:0 set
  and LAST clear, also on a descriptor with ROWS or ROW_BYTES zero. Each must
  end within 200 cycles with STATUS 0x104, COUNT 0, BYTES 0 and DESC at the
  descriptor, with no AR or AW of the channel and no row of its TCM window
  read or written
- their legal neighbours, which must run and pass the checks of a round with
  DESC at the last descriptor. These are rows that end exactly at 0xFFFF_FFFF,
  the extreme strides with the last row exactly at 0x8000_0000 or
  0xFFFF_FFF0, single rows whose stride would leave DRAM, a LAST descriptor
  with NEXT bits 4:0 set, and empty descriptors whose SRC, DST, direction and
  NEXT are out of range, alone with LAST or ahead of a legal LAST descriptor.
  The 65,535-row runs are writes from one DTCM row, with a memory that answers
  at once
- a core START and the next STATUS load against a command-port abort of the
  same idle channel, with the abort from four cycles before to four cycles
  after the START. STATUS must read BUSY at that load, and the run must end
  with DONE or ABORTED and pass the checks of a round

==========================================  =======================================
Result (seeds 1 to 3)                       Value
==========================================  =======================================
channels ended DONE, ABORTED                220 to 235, 26 to 36 per seed
channels ended with ERROR READ, WRITE,      13 to 22, 5 to 9, 15 to 17, 23 to 26
TCM, DESCRIPTOR                             per seed
destination rows checked                    28,293 to 30,021 per seed
AXI bursts, read and write                  2,539 to 2,624 and 1,100 to 1,206
bursts outstanding, largest                 4
W pauses inside a burst                     0
==========================================  =======================================

Hand-planted faults in a scratch copy were caught as follows:

- a burst cut that ignores the 4 KB boundary, by the assertion
  ``burst_inside_page``
- an AW issued before its burst is buffered, by wrong DRAM rows and a hung
  channel, with the assertion switched off
- rows of one channel drained out of order, by the prefix check
- an abort that does not drop buffered rows, by rows written after the abort

``make test-dma-reduced`` builds the same testbench with ``Channels = 2``,
which gives mz_dma the configuration ``MzDmaLayoutCfg``, and runs seeds 1 to 3
with 80 rounds each. ``DMA_REDUCED_SLOTS=2`` builds it with two buffer slots as
well, and the testbench then allows at most two bursts outstanding. The chain
beside the ping-pong pair runs on channel 1, the overlay and the register
checks use channel 1, and aborts come within 375 cycles of the start instead of
1,500 because two channels finish sooner. The register checks also expect the
offsets from 0x40 up to be reserved, an overlay start and an abort for channel
2 to be ignored, and the state bits of channels 2 to 7 to stay clear
throughout.

=====================================  ======================  ======================
Result per seed (seeds 1 to 3)         4 slots                 2 slots
=====================================  ======================  ======================
channels ended DONE, ABORTED           113 to 120, 24          105 to 119, 24 to 28
channels ended with ERROR READ         4 to 5                  4 to 12
channels ended with ERROR WRITE        5 to 6                  3 to 6
channels ended with ERROR TCM          4 to 8                  3 to 7
channels ended with ERROR DESCRIPTOR   6 to 10                 7 to 9
destination rows checked               16,136 to 17,421        15,600 to 16,638
AXI read bursts                        1,467 to 1,556          1,387 to 1,499
AXI write bursts                       565 to 619              466 to 533
bursts outstanding, largest            4                       2
W pauses inside a burst                0                       0
=====================================  ======================  ======================

The top-level test ``overlay_playback`` runs a playback kernel on ping-pong
frames of 480 samples (channel 0 in, channel 1 out to DRAM) for six frames,
then resets the core and runs it again while the AP sends ``OVL_LOAD region=2
src=0x80400000 len=0x8000`` and ``OVL_COMMIT region=2``. It prints both cycle
counts and fails when the second run is more than 5 % slower, when the
checksums of the two runs differ, or when the overlay channel does not start
and end inside the second run. The reference model holds the DMA registers
that the test programs.
