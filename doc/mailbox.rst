Mailbox protocol
================

The AP and the DSP talk through doorbells and message words, and the AP changes
code, cache ways and protection through the command interface. Both sit in the
host register block (Interface specification, Host registers).

Doorbells
---------

Each direction has 16 doorbells and 16 message words. The AP writes a message
word and then sets the doorbell with A2D_SET. A pending AP-to-DSP doorbell n is
interrupt source n of the core, and the handler reads A2D_MSG[n] and clears the
doorbell by writing 1 to its bit of A2D_PENDING. The other direction works the
same way through D2A_MSG, D2A_SET and D2A_PENDING, and ap_irq_o is high while an
enabled DSP-to-AP doorbell is pending. A doorbell that is set again before it was
cleared stays set once. The message word therefore belongs to the receiver until
it clears the bit.

Commands
--------

The AP writes ARG0 to ARG2 and then CMD, and polls CMD_STATUS until BUSY is
clear. One command runs at a time. The driver syntax names each argument, for
example ``mz_mbox OVL_LOAD region=2 src=0x80400000 len=0x8000``.

==========  ====  ==================  ==================  ==========  =====================================
Command     CMD   ARG0                ARG1                ARG2        Done when
==========  ====  ==================  ==================  ==========  =====================================
OVL_LOAD    1     region              src (byte address)  len         the DMA channel has started
OVL_COMMIT  2     region              --                  --          all covered I-cache lines are gone,
                                                                      no bundle fetched from one can
                                                                      retire, and the region is LIVE
REPART      3     itcm_ways (0 to 3)  --                  --          the new split is in force
MPU_COMMIT  4     set (0 or 1)        --                  --          the set is active
DMA_ABORT   5     ch (< CONFIG.DMA)   --                  --          the channel is idle
==========  ====  ==================  ==================  ==========  =====================================

Error codes
~~~~~~~~~~~

====  ================  ==========================================================
ERR   Name              Meaning
====  ================  ==========================================================
0     OK                success
1     BAD_COMMAND       unknown command code
2     BAD_ARG           an argument is out of range
3     REGION_STATE      the region is in the wrong state for the command
4     BUSY              a resource the command needs is taken
5     REGION_IN_USE     the committed PC lies in the region
6     TRANSFER          the transfer of the region ended with an error
7     ABORTED           the transfer of the region was aborted
8     NOT_BUILT         reserved, no command of this release returns it
====  ================  ==========================================================

OVL_LOAD
~~~~~~~~

The checks come in this order:

==========================================================  ==============
Case                                                        ERR
==========================================================  ==============
region out of range, ``src`` or ``len`` not a multiple of   BAD_ARG
16, ``len`` above the region size
the committed PC lies in the region                         REGION_IN_USE
channel OVL_CH is busy, or any overlay transfer is open     BUSY
==========================================================  ==============

The command then records ``src`` and ``len`` for the region (``ovl_src`` and
``ovl_len`` in mz_host_seq, both 0 after the system reset) and clears the
failure record of the region. It sets the region LOADING and drops the fetch
queue, F2 and loop buffer entries that came from it, and no bundle of the old
image runs afterwards. It then starts channel OVL_CH on one row of ``len``
bytes from ``src`` to the base of the region and ends with OK once the channel
has taken the start. The command ends with BUSY and the region stays LOADING
where a core START took the channel first, and where OVL_CH names a channel at
or above CONFIG.DMA, which never takes the start. A ``len`` of 0 moves nothing
and seals the region at once.

The transfer stays open until the channel ends. The region becomes SEALED when
the transfer has written exactly ``len`` bytes without error, which is the
channel ending with DONE. A channel that ends with ERROR or ABORTED leaves the
region LOADING and records TRANSFER or ABORTED for the region. The next
OVL_COMMIT of the region fails with that code and clears the record. Bytes that
landed before the error or abort stay in the region, and DMA microarchitecture
(Abort) says which they are. The AP reads how the transfer ended in
DMA_STATUS[OVL_CH] and the length of the landed prefix in DMA_BYTES[OVL_CH],
both in the host register block.

OVL_COMMIT
~~~~~~~~~~

The steps are:

1. Wait while a transfer into the region is open. A DMA_ABORT written in this
   wait is taken. It aborts the channel in ARG0, leaves REFUSED clear and CMD at
   OVL_COMMIT, and the commit goes on waiting. Where that channel carried the
   transfer of the region, the transfer ends ABORTED and the commit fails with
   ABORTED. A channel at or above CONFIG.DMA is ignored.
2. Fail with TRANSFER or ABORTED where the last transfer of the region failed,
   leaving it LOADING.
3. A LOADING region with no transfer open is closed, which makes it SEALED. A
   LIVE region fails with REGION_STATE.
4. Drop the fetch queue, BTB and loop buffer entries that came from the
   region, and invalidate each I-cache line of the DRAM range that the last
   accepted OVL_LOAD of the region read (``src`` to ``src + len - 1``, as
   recorded under `OVL_LOAD`_), with the fetch words from that range. The ITCM
   range of the region needs no walk, because the I-cache holds only DRAM
   lines.
5. Once the walk is done, redirect fetch from the commit stage at the next
   bundle boundary, as MPU_COMMIT does. Bundles that decode took from the old
   lines before the walk ended are dropped there and fetched again, and none of
   them retires after the command ends. The bundle at the boundary itself
   retires first. A core that is not running has no such bundle, and this step
   ends at once. Without a walk (``len`` of 0) the step is left out.
6. Set the region LIVE.

Boot uses this path. The host writes region 0 directly and then sends
``OVL_COMMIT region=0``, which seals and commits it.

REPART
~~~~~~

REPART sets how many I-cache ways serve as region 4. Ways 3, 2 and 1 are
converted in that order, 8 KB each, and region 4 spans ``itcm_ways * 8 KB`` from
0x0002_0000. The checks come in this order:

==========================================  ==============
Case                                        ERR
==========================================  ==============
``itcm_ways`` above 3                       BAD_ARG
the committed PC lies in region 4           REGION_IN_USE
a transfer into region 4 is open            BUSY
==========================================  ==============

A REPART to the current count ends with OK and leaves region 4 alone.
Otherwise the command stops allocation into the ways that change, waits for
the fills and prefetches already aimed at them, invalidates them and drops
fetch words of region 4. It then writes the new count, which ITCM_WAYS shows,
and sets region 4 LOADING, whether it grew or shrank. The AP then loads it by
host writes or OVL_LOAD and commits it with OVL_COMMIT like any other region.
Bytes of a way that stays in region 4 are kept, and a way that returns to the
cache comes back empty. The way map survives a core reset and is cleared only
by the system reset.

MPU_COMMIT
~~~~~~~~~~

MPU_COMMIT makes the named set active between two committed bundles, after which
younger bundles are fetched again. A set other than 0 or 1 fails with BAD_ARG,
and no other error occurs. While the core is not running the switch is made at
once. While it runs, the switch follows the next bundle that commits or traps,
or is made at once when no bundle is at the commit point, and the command ends
in the cycle after it. Naming the set that is already active runs the same
steps.

The core reset returns the MPU to its reset state with set 0 active. An
MPU_COMMIT that has not ended when CORE_STATUS.RESETTING rises, or is written
while it is set, therefore waits until the core-reset sequence is over. The
switch is then made at once in the first cycle after the core reset, because
the core is held and no bundle runs, and the command ends in the cycle after
it. The named set is active after the sequence, whether the command was written
in the quiesce, in the reset or in the cycle the reset ends. A switch that was
made just before RESETTING rose is undone by the reset and made again
afterwards.

DMA_ABORT
~~~~~~~~~

DMA_ABORT fails with BAD_ARG for a channel at or above CONFIG.DMA. Otherwise it
aborts the channel and ends with OK when the channel is idle, at once for an
idle channel.
The channel fetches no more descriptors and issues no new burst, drops the R
data that still arrives, sends in full only the write bursts whose AW has gone
out, and waits for its B and system-port responses. The other channels go on.
The BYTES register of the channel gives the length of the prefix of its
current descriptor that landed. The AP reads it at DMA_BYTES[ch] once the
command has ended, and the STATUS of the channel at DMA_STATUS[ch]. An abort
of the channel carrying an overlay transfer ends that transfer ABORTED.
