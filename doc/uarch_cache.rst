Cache microarchitecture
=======================

The I-cache (mz_icache) serves fetch from DRAM at 0x8000_0000 and up. Its line
fills and prefetches, and the fills and write-backs of the D-cache, leave
through one 128-bit AXI4 master, which mz_axi_arb shares between the two
caches. Three of the I-cache ways can be converted into region 4 of the ITCM
with REPART. The registers and the address map are given in Interface
specification, and the REPART command in Mailbox protocol.

I-cache
-------

==============  ==========================================================
Item            Value
==============  ==========================================================
size            32 KB, 4 ways of 8 KB, 128 sets, 64-byte lines
address split   tag bits 31:13, set bits 12:6, block bits 5:4
data            one mz_ram_sp of 512 x 128 per way (row = set, block),
                two fakeram_256x128 each, eight in all
tags            one mz_ram_sp of 256 x 32 per way, one fakeram7_256x32
                each, with the 19-bit tag in the lower 128 rows
valid bits      one per line, 512 in flops
replacement     tree pseudo-LRU, three bits per set, in flops
line buffers    two, each one line with a valid and an error bit per block
==============  ==========================================================

A lookup reads the tags and the block of all cache ways in the request cycle,
and the tags are compared in the next cycle, when the block of the hit way
goes to fetch through a 4:1 mux. A core reset, a walk or a way release clears
the valid bits at once, and the compare sees their present value.

mz_icache holds the lookup, the RAMs, the allocation and the prefetch check.
mz_icache_fill holds the two line buffers and drives the AXI read channels.
mz_icache_regs holds the core registers and chooses between the two
invalidate requesters, mz_icache_walk walks the tags for a range invalidate,
and mz_icache_victim picks the victim of a set.

Lookup
~~~~~~

Fetch presents a 16-byte block address in cycle c. The I-cache compares it in
the same cycle with the two line buffers, and reads the tag and data RAMs of
all cache ways when no buffer holds the line.

=================================  ================================================
Case                               Answer in cycle c+1
=================================  ================================================
block held by a line buffer        ``rsp.valid`` with the block from the buffer, and
                                   ``bus_err`` set on all four words if its beat
                                   failed
line in a buffer, block not yet    no ``rsp.valid``
arrived
tag hit in way w                   ``rsp.valid`` with the block of way w
miss                               no ``rsp.valid``, a fill starts in c+1 when a
                                   buffer is free and the MPU allowed the fetch
RAMs taken by the walk, a tag      no ``rsp.valid``
write or an install write
=================================  ================================================

Fetch issues a request that saw no ``rsp.valid`` again, and a miss is answered
on the first repeat after its block has arrived. A hit updates the pseudo-LRU
bits of its set.

Line buffers and fills
~~~~~~~~~~~~~~~~~~~~~~

A demand miss takes a line buffer in the compare cycle, picks the victim way
and clears the valid bit of that way for the set. The new tag is written in the
next cycle from registers, and the RAM enables do not wait for the compare.
The read is a wrapping burst of four 16-byte beats (ARLEN 3, ARSIZE 4, WRAP)
that starts at the missing block, which therefore comes first. Fetch is
answered from the buffer as each block arrives and goes on from the buffer
while the rest of the line comes in.

A miss takes a buffer only when the MPU check of fetch allowed the block.
Fetch checks the request in the request cycle and registers the result, and
the cache reads that flop (``fetch_refused_i``) in the compare cycle. The
handling of a refused miss and the granule rule for fills are given in MPU
microarchitecture (Fetches and the bus).

Each arrived block is written into the victim way in a cycle without a lookup.
While both buffers are taken, a miss may be waiting for one. The writes then
go first and the lookup gets no answer. A buffer that answers the request of
the cycle is not taken for a new miss, because its data and error bits are read
in the next cycle. After the fourth write the valid bit is set and the buffer
is free. A buffer is not freed before its last beat has arrived.

The victim is chosen as follows:

- Only ways that are still cache, not locked and not the victim of the other
  buffer in the same set are candidates.
- The first invalid candidate is taken, else the pseudo-LRU way when it is a
  candidate, else the next candidate above it.
- When no way is a candidate (all ways of the set are locked or converted),
  the line is fetched into the buffer and served from there, but not
  installed. The buffer keeps answering until a later miss takes it, unless
  one of its beats failed. Code in such a set runs from DRAM one line at a
  time.

Next-line prefetch
~~~~~~~~~~~~~~~~~~

A demand miss, and the first fetch hit in a prefetched buffer, start a prefetch
of the next line when the other buffer is free, that line is neither in the
tags nor in a buffer, a way of its set can take it, and the active MPU set
allows the fetch of both of its 32-byte granules. The check reads the tags in
the first cycle after the trigger in which the tag RAMs are free, and compares
them in the cycle after that. Two copies of mz_mpu_check test the line in the
read cycle against ``mpu_region_i`` at the privilege ``mpu_user_i``, and the
result is registered for the compare. A line at the edge of a refused region
is left to a demand fetch. A prefetch does not run ahead of a demand miss:

- When a demand and a prefetch read request both wait for the port, the
  demand one is presented first.
- A read request on the I-cache port of mz_axi_arb holds with its payload
  from the cycle it is presented to its handshake, as AXI requires. A demand
  miss does not displace a presented prefetch request and waits for that
  handshake.
- A prefetch whose read request is not presented yet, because the demand
  request of the other buffer holds the port, is withdrawn when fetch misses
  and no other buffer is free. Its buffer then serves the demand miss.
- A prefetch whose request has been accepted completes and is installed like
  a demand fill.

Nothing is prefetched past 0xFFFF_FFC0, during a range invalidate or while the
core-reset sequence quiesces the caches.

AXI errors
~~~~~~~~~~

A beat that returns SLVERR or DECERR sets the error bit of its block in the
buffer, and a line with an error is not installed.

- A demand buffer answers a fetch of a failed block with ``bus_err`` on all
  four words. Fetch marks them FETCH_BUS, and the bundle that reaches the
  word traps precisely with its address. Blocks of the line that arrived
  without error are answered normally.
- Once a failed block has been answered, the buffer answers no further fetch.
- A buffer that holds a failed block is freed after its last beat, even when
  fetch has not taken that block. Two fills of one line can both fail before
  the trap, and neither keeps its error. The fetch after the handler therefore
  misses and reads DRAM again instead of finding the old error (Design review,
  DR-2).
- An error on a prefetch is dropped. The buffer stops answering at once and
  is freed after its last beat, and a later demand fetch of the line reads it
  again.

Way locking
~~~~~~~~~~~

IC_LOCK bit w keeps way w out of the victim choice. Lines already in a locked
way stay there, hit normally and are still removed by a range invalidate. To
lock code, software locks all ways but one, fetches or runs the code and then
locks that way too.

Range invalidate
~~~~~~~~~~~~~~~~

A range is given by its first and last byte, and covers all lines that hold a
byte of it. The core (through IC_INV_ADDR, IC_INV_LEN and IC_INV_CTRL) and the
command sequencer (for OVL_COMMIT) share one walker. A sequencer request goes
first when both wait.

#. At the start, each line buffer whose line lies in the range is poisoned.
   It answers no further fetch, is not installed and is freed after its last
   beat.
#. The walker visits one set per cycle, from the set of the first line, for
   as many sets as the range has lines and at most 128. In each set it clears
   the valid lines of the cache ways whose line address lies in the range.
#. Three cycles after the last clear the walker drives the fetch invalidate
   (``mz_fetch_inval_t``) with the range, and fetch drops queue, BTB and loop
   buffer words from it.
#. mz_icache_regs then raises ``refetch_req_o`` to the commit stage. mz_commit
   redirects fetch at the next bundle boundary, as for an MPU switch, and
   answers with a one-cycle ``refetch_done_i``. A core that is not running is
   answered without a redirect. The request is then done, and BUSY falls or
   the request of the sequencer ends.

While the walk runs, no fill or prefetch starts, and while it reads the tag
RAMs, one set per cycle, fetch is answered only from the line buffers. The
walk reads the tags of a set in one cycle and clears the valid bits in the
next. Blocks that fetch took before the walk ended are dropped by the fetch
invalidate if they are still in fetch. Bundles that decode took before it can
hold old words, and the commit-stage redirect drops those that are younger
than the bundle at the boundary. No bundle fetched from a covered line retires
after the request is done, and software needs no ISYNC after BUSY reads 0.
The walker takes no new request until the refetch of the last one is done.

Region 4 and REPART
~~~~~~~~~~~~~~~~~~~

``itcm_ways`` (0 to 3) comes from the command sequencer. Ways 3, 2 and 1 are
converted in that order, and way w holds region 4 bytes ``(3 - w) * 8 KB`` up
to ``(4 - w) * 8 KB``, with row ``offset[12:4]`` of its RAM.

- A converted way takes no part in lookups, victim choice or the walk. Its
  RAM is driven only by the region 4 port of mz_tcm, which keeps the region
  state, the read-modify-write and the arbitration of region 4 as for regions
  0 to 3.
- The way map and the region 4 RAM path are in the system reset domain. The
  core reset clears the tags, line buffers, lock and invalidate registers of
  the cache ways only, and a LIVE region 4 keeps its code (Design review,
  R-5).

REPART runs in the command sequencer as below (Mailbox protocol, REPART):

#. The checks refuse the command (BAD_ARG, REGION_IN_USE, or BUSY while an
   OVL_LOAD transfer into region 4 is open).
#. In CmdRepartRelease the sequencer drives ``release_ways`` with the ways
   that change. The I-cache stops choosing them as victims and hitting in
   them at once, waits until no line buffer has one of them as victim, clears
   their valid bits and raises ``release_done``.
#. CmdRepartFlush flushes region 4 from fetch, and CmdRepartSet writes the new
   ``itcm_ways`` and sets region 4 LOADING. ``release_ways`` stays set up to
   and including the switch, and no fill is aimed at a way in between.

mz_itcm treats region 4 as a fifth region whose RAM is reached through
``region4_req_o``. mz_icache maps byte offset bits 14:13 to way
``3 - offset[14:13]`` and bits 12:4 to the row, and returns the data one cycle
later, like a region RAM.

A REPART to the current count ends with OK and changes nothing.

Resets and quiesce
~~~~~~~~~~~~~~~~~~

mz_icache is in the core domain except for its way map input and the region 4
RAM path. While ``quiesce_i`` is high no fill or prefetch starts, and
``idle_o`` is high once no read request is presented and no buffer waits for a
beat. mz_dsp adds ``idle_o`` to the idle signal of the core, and the
core-reset sequence waits for the I-cache transactions to finish.

Shared AXI master
-----------------

mz_axi_arb has two client ports with the types of the master, port 0 for the
I-cache and port 1 for the D-cache. Its master port ``master_req_o`` drives
``cache_req_o`` of mz_dsp.

==============  ========  ====================================================
Client          IDs       Use
==============  ========  ====================================================
I-cache         0 to 7    demand fill of buffer b with ID b, prefetch into
                          buffer b with ID 4 + b
D-cache         8 to 15   assigned by the D-cache
==============  ========  ====================================================

- AR and AW each pass through a register in front of the port. A valid held
  at the port stays until its handshake, whatever a client does.
- AR requests take turns between the clients, starting after the client last
  granted. An I-cache prefetch (ID bit 2 set) yields to a D-cache read once,
  in the first grant cycle in which both are presented, and takes its turn
  after that. A demand request therefore waits at most for two D-cache grants
  and the prefetch request presented ahead of it.
- AW requests also take turns. W beats follow the granted AW order through a
  queue of four grants, and the W beats of a client pass only once its AW has
  been granted.
- R and B go to the client named by ID bit 3, with the ready of that client.

The order of accesses to one address is kept as follows:

- An I-cache read of a line that a write still owes its B response waits in
  the arbiter until that response has arrived. The arbiter keeps the line
  range of up to four writes from the cycle after their AW grant to their B
  response, grants no I-cache read in the cycle of an AW grant, and holds an
  AW while all four entries are in use. Code written through the D-cache,
  cleaned and then invalidated in the I-cache is thus read back new, even
  where the clean reports done before its B responses.
- No AW is granted while an I-cache read waits in the AR register, because
  that read was checked against the tracked writes at its grant only. A write
  granted after the read therefore cannot reach the port before it.
- The D-cache orders its reads and writes itself, and AXI keeps the order
  within one ID.
- The I-cache does not have two reads of one line outstanding in buffers that
  answer fetch.

===========  ====================================================
AR field     I-cache value
===========  ====================================================
ARADDR       16-byte aligned, the missing block or the line base
ARLEN        3
ARSIZE       4 (16 bytes)
ARBURST      WRAP
ARCACHE      0b0011
ARPROT       0b100 (instruction, secure, unprivileged)
===========  ====================================================

A 64-byte wrapping burst cannot cross a 4 KB boundary.

Verification
------------

The unit testbench (dv/unit/icache) runs mz_icache behind mz_axi_arb. An AXI
memory answers with random latency, random gaps in R, reordering across IDs
and random ready on all channels. It takes read data from the image when the
address is accepted, and a burst in flight can carry old contents. A
D-cache stand-in on the second client issues reads and writes with IDs 8 to
15, some of them into the code. The fetch driver follows the fetch protocol
(a request that sees no answer is issued again after one other request) over
a 64 KB window with straight runs and random jumps. A commit-stage stand-in
answers each refetch request after 0 to 6 cycles. ``make test-icache`` runs
seeds 1 to 3 and fails on any of these:

- An answer without ``bus_err`` differs from the image, or from a value that
  the block held before an unfinished invalidate.
- An answer with ``bus_err`` has no failed beat left to match it. This
  catches an error that is answered twice from one fill.
- No answer comes for the wanted block within 3,000 cycles.
- A victim is a locked, converted or released way, or a converted way holds a
  valid line.
- An I-cache read is accepted while a write to its line waits for its B
  response, an AR changes before its handshake, or a read burst has other
  than four 16-byte WRAP beats.
- A region 4 read returns other data than the last write to that row.
- A range or sequencer invalidate, a way release or a quiesce does not end.
- A range or sequencer invalidate ends before a refetch was answered, or a
  refetch is asked for without a fetch invalidate before it.
- No prefetch is withdrawn in the whole run.
- A demand read starts at a block whose fetch the MPU refuses, or a prefetch
  reads a line that holds a refused granule.
- The MPU phase refuses no miss or no prefetch.

The scenario mixes traffic with 40 rewrites and invalidates of code that is
being fetched (by the core registers and by the sequencer port), a tight loop
over four lines rewritten and invalidated eight times, an invalidate of all of
DRAM, way locks of three and of four ways, SLVERR on 80 blocks followed by a
repair, a second invalidate of all of DRAM followed by 8,000 cycles in which
the master refuses AR in alternate windows of 60 cycles while fetch gives up
10% of its unanswered requests (this phase withdraws prefetches), an MPU
phase, six way conversions with region 4 traffic, a quiesce, and a core reset
with region 4 kept. The MPU phase runs 5,000 cycles in user mode and 5,000 in
supervisor mode, each after an invalidate of all of DRAM. Its set allows fetch
from the code window, takes it away from 12 runs of 1 to 64 granules that
start on any granule, and gives it back to two runs of 1 to 8 granules. Each
of the 12 runs refuses supervisor fetch with a chance of one half. The
testbench applies the rule of MPU microarchitecture itself, drives the
registered fetch result of each request, and lets fetch run on past a refused
block, as fetch does until the trap redirects it. The assertions of the
design run throughout. Among them, ``ar_stable`` in mz_icache_fill requires
that a read request on the I-cache client port keeps its valid and payload
until its handshake, and ``failed_line_not_answered_after_end`` that a buffer
holding a failed block answers no fetch after the cycle in which its last beat
shows.

=========================  ==================================================
Run                        Result
=========================  ==================================================
test-icache, seed 1        8,850 answers (4,690 from the ways), 15 error
                           answers, 797 prefetches (10 withdrawn), 52
                           invalidates, 11,550 D-cache beats, 227 refused
                           fetches, 239 refused misses, 6 refused
                           prefetches, 524 reads checked against the MPU
test-icache, seed 2        9,146 answers (5,007 from the ways), 30 error
                           answers, 839 prefetches (11 withdrawn), 52
                           invalidates, 12,180 D-cache beats, 106 refused
                           fetches, 95 refused misses, 3 refused
                           prefetches, 518 reads checked against the MPU
test-icache, seed 3        8,877 answers (4,583 from the ways), 23 error
                           answers, 829 prefetches (4 withdrawn), 52
                           invalidates, 12,149 D-cache beats, 122 refused
                           fetches, 115 refused misses, 4 refused
                           prefetches, 534 reads checked against the MPU
=========================  ==================================================

``ICACHE_SEEDS`` of 1 to 40 also pass, with 2 to 11 prefetches withdrawn, 14
to 52 error answers, 81 to 300 refused misses and 2 to 11 refused prefetches
per seed.

We checked that the testbench fails with each of these faults in the RTL:
no valid bits cleared by the walk, a failed block answered again, no
poisoning at the walk start, a failed line installed, no hold of an I-cache
read behind a write, and the AR hold of mz_icache_fill never set (mutation
row M36, which ``ar_stable`` reports on seeds 1 to 3). A failed line that
stays in its buffer after its last beat, because fetch never took its failed
block, is reported by ``failed_line_not_answered_after_end`` on seeds 1 to 3.
With the MPU term taken out of the demand allocation (mutation row M55), seeds
1 to 3 fail with 59, 24 and 39 demand reads of refused blocks. With the MPU
term taken out of the prefetch allocation, they fail with 3, 1 and 3
prefetches of lines that hold a refused granule.

The top-level tests give these results:

=====================  ======================================================
Test                   Result
=====================  ======================================================
``straight_dram``      seeds 1 and 2, 2,000 bundles in 2,000 cycles from a
                       warm I-cache, 1.000 bundles per cycle
``branch_cost_dram``   0.50 extra cycles per correctly predicted taken branch,
                       the same as ``branch_cost`` from ITCM
``region4``            REPART to three ways, a loop in DRAM through the one
                       cache way left, code in the third way of region 4, a
                       core reset and the same run again
``reset_core_dram``    a core reset 3,000 cycles into a 5,000-bundle program
                       in DRAM, larger than the I-cache, then the program
                       again to its end
=====================  ======================================================

``test-host`` checks REPART against its model with BAD_ARG, with
REGION_IN_USE for a committed PC in region 4, with a REPART to the current
count, and with conversions from 0 to 2, 3, 1, 0 and 2 ways, reading back
ITCM_WAYS and REGION_STATE.

Timing
------

``make synth UNIT=mz_icache`` (ORFS Yosys, then OpenSTA at the WC corner, no
placement) gives the figures below. The area includes the twelve macros, eight
for the data and four for the tags.

========================  ======================================================
Figure                    Result
========================  ======================================================
cells                     34,996, 16,293.0 um2
flops, latches            2,319, none
worst setup slack         618.9 ps, ``itcm_ways_i`` to ``fetch_rsp_o`` through
                          the way mask and the tag compare
worst reg2reg slack       1,546.5 ps, tag RAM of way 3 to the pseudo-LRU bits
``fetch_refused_i``       1,110.5 ps, to the pseudo-LRU bits through the demand
                          allocation
prefetch MPU check        1,148.2 ps into ``prefetch_compare_allow_q`` from an
                          input port, 1,830.1 ps from ``prefetch_line_q``
========================  ======================================================

The last two rows come from ``report_checks`` of OpenSTA on the same netlist,
with the constraints of ``syn/sta.tcl``. The same run without the MPU terms
gave 32,507 cells (16,017.5 um2), 2,318 flops and 517.5 ps on the same worst
path.

``make synth UNIT=mz_axi_arb`` gives 3,618 cells (463.2 um2), 358 flops, no
latch and 271.7 ps of worst setup slack, on a path from a client request port
to a client response port with the port budgets at both ends. Between
registers the slack is 1,646.8 ps.

Limits
------

- A lookup reads all cache ways and costs four 128-bit reads and four tag
  reads. The tag macros use 128 of their 256 rows.
- Way locking is tested in the unit testbench only. At the top the core range
  invalidate runs in ``icache_split`` and the OVL_COMMIT invalidate in
  ``dma_overlay`` and ``ovl_commit_stale``.
