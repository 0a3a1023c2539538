Mailbox protocol
================

The AP and the DSP talk through doorbells and message words, and the AP changes
code, cache ways and protection through the command interface. Both sit in the
host register block described in the interface specification.

Doorbells
---------

Each direction has 16 doorbells and 16 message words. The AP writes a message
word and then sets the doorbell with A2D_SET. A pending AP-to-DSP doorbell n is
interrupt source n of the core, and the handler reads A2D_MSG[n] and clears the
doorbell by writing 1 to its bit of A2D_PENDING. The other direction works the
same way through D2A_MSG, D2A_SET and D2A_PENDING, and ap_irq_o is high while an
enabled DSP-to-AP doorbell is pending. A doorbell that is set again before it was
cleared stays set once, so the message word is the receiver's to read before it
clears the bit.

Commands
--------

The AP writes ARG0 to ARG2 and then CMD, and polls CMD_STATUS until BUSY is
clear. One command runs at a time. The driver syntax names each argument, for
example ``mz_mbox OVL_LOAD region=2 src=0x80400000 len=0x8000``.

==========  ====  ==================  ==================  ==========  =====================================
Command     CMD   ARG0                ARG1                ARG2        Done when
==========  ====  ==================  ==================  ==========  =====================================
OVL_LOAD    1     region              src (byte address)  len         the DMA channel has started
OVL_COMMIT  2     region              --                  --          every covered I-cache line is gone
                                                                      and the region is LIVE
REPART      3     itcm_ways (0 to 3)  --                  --          the new split is in force
MPU_COMMIT  4     set (0 or 1)        --                  --          the set is active
DMA_ABORT   5     ch (0 to 7)         --                  --          the channel is idle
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
6     TRANSFER          the region's transfer ended with an AXI error
7     ABORTED           the region's transfer was aborted
8     NOT_BUILT         the unit the command needs is not in this build
====  ================  ==========================================================

OVL_LOAD
~~~~~~~~

The command checks its arguments, refuses the region that holds the committed PC
with REGION_IN_USE, and refuses with BUSY while the channel is busy or any
overlay transfer is open, so two overlay loads never share the channel. ``len``
is a multiple of 16 bytes and at most the region size, and ``src`` is 16-byte
aligned, or the command fails with BAD_ARG. The command sets the region LOADING
and drops the fetch queue, F2 and loop buffer entries that came from the
region, so no bundle of the old image runs afterwards. It then programs channel
OVL_CH to copy len bytes from src to the region's base, and ends once the
channel has started. The region becomes SEALED when the transfer has written
exactly len bytes without error. A transfer that ends with an error or an abort
leaves the region LOADING and records TRANSFER or ABORTED for the next
OVL_COMMIT of that region.

OVL_COMMIT
~~~~~~~~~~

The steps are:

1. Wait while a transfer into the region is open. DMA_ABORT is still taken in
   this wait, and the commit then fails with ABORTED.
2. Fail with TRANSFER or ABORTED where the region's last transfer failed, leaving
   it LOADING.
3. A LOADING region with no transfer open is closed, which makes it SEALED. A
   LIVE region fails with REGION_STATE.
4. Invalidate every I-cache line in the region's range, and drop the fetch queue,
   BTB and loop buffer entries that came from it.
5. Set the region LIVE.

Boot uses this path: the host writes region 0 directly, then sends
``OVL_COMMIT region=0``, which seals and commits it.

REPART
~~~~~~

REPART sets how many I-cache ways serve as region 4. It is refused with
REGION_IN_USE while the committed PC lies in region 4 and with BUSY while a
transfer into region 4 is open. It stops allocation into the ways that change,
waits for fills and prefetches already aimed at them, invalidates them, remaps
them and sets region 4 LOADING.

MPU_COMMIT and DMA_ABORT
~~~~~~~~~~~~~~~~~~~~~~~~

MPU_COMMIT makes the named set active between two committed bundles, after which
younger bundles are fetched again. A set other than 0 or 1 fails with BAD_ARG,
and no other error occurs. While the core is not running the switch is made at
once. While it runs, the switch follows the next bundle that commits or traps,
or is made at once when no bundle is at the commit point, and the command ends
in the cycle after it. Naming the set that is already active runs the same
steps. DMA_ABORT stops issuing for the channel, drops
its buffered and returning data, waits for its B responses, and ends when the
channel is idle. The bytes it wrote are in the channel's status register.

Commands that need a unit that the build does not have yet end at once with
NOT_BUILT, and the known-issues list names them.
