MPU microarchitecture
=====================

The memory protection unit checks every instruction fetch and every data
access of the core against a table of 16 regions. It holds two such tables,
the active set and the shadow set. The core's checks always read the active
set, and only the other set can be written, so a new table is built while the
old one stays in force. ``MPU_COMMIT set=N`` makes set N active at one bundle
boundary.

mz_mpu holds the registers, takes writes from the core and the host, and
switches the sets. The checks themselves are copies of mz_mpu_check, each fed
with the active set from mz_mpu. Fetch has one, the LSU has one per memory
slot, and the I-cache has two for its next-line prefetch.

Regions
-------

A region is a base, a limit and six permission bits. Base and limit have a
granularity of 32 bytes, and the limit names the last granule that the region
covers, so a region covers ``BASE <= addr[31:5] <= LIMIT``. A region whose
limit lies below its base, or whose EN bit is clear, matches nothing.

The rule for one access is:

- Among the enabled regions that contain the address, the highest-numbered one
  decides. The access is allowed when that region grants the permission for
  the access type (R for a load, W for a store, X for a fetch) at the current
  privilege level, supervisor or user (STATUS.USER).
- Where no region contains the address, a supervisor access is allowed and a
  user access faults.

Every access that the MPU checks is aligned, and no access is wider than 16
bytes, so one access never spans two granules and needs one check. The ITCM,
the DTCM, the core-local registers and DRAM are all checked alike.

After a core reset set 0 is active, and in both sets region 0 covers the whole
map (BASE 0, LIMIT 0xFFFF_FFE0) with all six permissions and EN set, while
regions 1 to 15 are zero. Code that never sets up the MPU therefore runs as if
there were none, in either mode. A set that is to restrict user code must
clear or narrow its region 0 before it is committed.

Registers
---------

The registers sit in the core-local block at 0x2000. The core reaches them at
``0x0020_2000`` with 32-bit supervisor accesses, and the host at the same
address on its slave port. The offsets are within the block.

==============================  ======  ===================================================
Offset                          Name    Contents
==============================  ======  ===================================================
0x000                           STATUS  bit 0 ACTIVE, the active set. Read only
0x100 + 0x100 s + 16 r          BASE    bits 31:5 first granule of region r of set s
0x104 + 0x100 s + 16 r          LIMIT   bits 31:5 last granule
0x108 + 0x100 s + 16 r          PERM    bits 2:0 supervisor R, W, X, bits 6:4 user R, W,
                                        X, bit 8 EN
==============================  ======  ===================================================

s is 0 or 1 and r is 0 to 15. Bits that the table does not name read as zero
and are dropped on a write. Offset ``0x10C + 0x100 s + 16 r`` and every offset
not in the table are reserved, so a core access there traps with
LOAD_UNMAPPED or STORE_UNMAPPED and a host access gets SLVERR.

Both sets can be read at any time. A write to a register of the active set is
dropped, which a core store sees like any write to a read-only register and
the host sees as OKAY. The check is made when the write reaches mz_mpu, so a
core store still in the store buffer when MPU_COMMIT makes its set active is
dropped too. Software must therefore finish its writes before it asks the AP
for the commit.

Set switch
----------

MPU_COMMIT runs in the host sequencer. Set numbers above 1 fail with BAD_ARG.
Otherwise the sequencer raises a switch request with the set number and waits.

- While the core is held, mz_mpu switches at once.
- While the core-reset sequence runs (``quiesce_o`` of the sequencer), the
  sequencer holds the request back and ignores a done pulse. The core reset
  returns the MPU to set 0, and the request rises in the first cycle after it,
  when the core is held, so the named set is active after the sequence.
- While it runs, the switch is a commit-stage event like an interrupt. mz_commit
  takes it after the next bundle that commits or traps, or at once when EX2 is
  empty. It flushes DE and EX1 and redirects fetch to the next PC, so every
  younger bundle is fetched and checked again against the new set. The queue,
  the F2 block and the loop buffers are dropped by this redirect.

The command ends one cycle after the switch. A commit naming the set that is
already active goes through the same steps.

The bundle at the boundary is checked against the old set for fetch and data.
Its fetch check was made in F1 and registered. Its data check is made in EX2
against a copy of the set that the LSU registers in every cycle. Because the
switch flushes EX1, EX2 holds no bundle in the cycle after a switch, so the
copy equals ``region_o`` whenever EX2 holds one. The one-cycle switch of
``active_q`` can therefore never split a bundle's checks between two sets.

Checks in the pipeline
----------------------

Each check compares the address with all 16 bases and limits at once, picks
the highest match, and reads the permission bit of that region for the access
type and privilege. Every input of a check comes from flops.

========  ================================================  ============================
Check     Address                                           Result
========  ================================================  ============================
fetch     F1 block address (a flop)                         registered into F2, marks all
                                                            four words of the block and
                                                            holds back an I-cache fill
prefetch  I-cache prefetch line, both granules, with the    registered, starts the
          fetch privilege                                   prefetch only when both allow
slot 1    EX2 address register, with STATUS.USER of the     EX2 cause of the slot, under
          bundle and the LSU's copy of the active set       every LSU cause, and holds
                                                            back a D-cache MSHR
slot 2    as slot 1                                         as slot 1
========  ================================================  ============================

A 16-byte fetch block lies inside one 32-byte granule, so one fetch check
covers the whole block. Words from a loop buffer are checked on their F1
address like words from the ITCM, so a buffered body is checked against the
set that is active when it is fetched, and never against an older one.

The fetch result only replaces the cause of a word that has no FETCH_UNMAPPED
cause. In F2 the order for one word is FETCH_UNMAPPED, FETCH_MPU, FETCH_REGION,
FETCH_BUS. The aligner then reports the first faulting word of the bundle as
before.

In the LSU the MPU result is kept apart from the slot's own cause, so the
register probe still runs and a reserved register offset still traps as
UNMAPPED. The slot's cause in EX2 is the LSU cause where there is one, and
otherwise LOAD_MPU or STORE_MPU where the MPU refused the access. The commit
point treats it like any other memory cause, so the bundle writes nothing, its
address generator updates included, and FADDR gets the data address. A load
that the MPU refuses may still read the DTCM or probe a register, which has no
side effect. A refused store never enters the store buffer, because its bundle
does not commit.

Fetches and the bus
-------------------

A fetch that the MPU refuses makes no read on the cache AXI master. Only two
kinds of I-cache read leave the core, and each is checked before it starts:

- A demand fill reads the line of a fetch that missed. Fetch checks the block
  in F1, in the cycle of the request, and registers the result into F2. The
  I-cache compares its tags in the next cycle and reads that flop
  (``icache_mpu_fault_o`` of mz_fetch) there. A refused miss takes no line
  buffer, picks no victim, starts no read and triggers no prefetch.
- A next-line prefetch reads a line only when the active set allows the fetch
  of both of its granules at the privilege of the fetch check. The I-cache
  checks the line in the cycle it reads the tags for the prefetch, registers
  the result, and starts the prefetch in the next cycle only when both checks
  allowed it.

A refused block that hits in a cache way or in a line buffer is read from
there, which makes no bus access, and its words are marked FETCH_MPU as
usual. F2 takes a refused I-cache block at once, without waiting for an
answer, and never requests a refused miss again. The rule holds on wrong paths
too, and a branch or a wrong-path prediction into refused code reads nothing.

The check is made on the access, and a fill always reads a whole 64-byte line.
A line holds two granules, and the fill for a permitted fetch also reads the
other granule of its line, even when the set refuses it. Those words then sit
in the cache, and a fetch of them is still refused, because every fetch is
checked on its own address. A prefetch never reads a refused granule. Software
that must keep code off the bus should therefore give its regions bounds on
64-byte lines (an even BASE and an odd LIMIT), so that no line mixes a granule
that allows fetch with one that refuses it.

Each check is made in the cycle before its fill or prefetch takes a line
buffer, and the read request can wait for the port after that. A fill that was
allowed before a set switch or a change of STATUS.USER is not stopped. It
completes and installs its line, and every fetch of that line after the switch
is checked against the new set. The qualification costs no cycle, because a
permitted miss starts its fill in the compare cycle as before.

Data accesses on the bus
------------------------

A data access that the MPU refuses never reaches the AXI master of the
D-cache. The D-cache looks up a DRAM load in EX1, before the check, but that
lookup only reads the tag and data arrays. The check is made in EX2, in the
cycle in which the D-cache compares the tags and allocates an MSHR for a
miss, and the D-cache allocates or joins an MSHR only for a lookup whose
``load_use_i`` is set. The LSU sets ``dc_load_use_o`` for a slot only when the
EX2 data of the slot is needed and its own check allows the load. Without an
MSHR there is no fill, and a victim is written back only when a filled line is
installed, so a refused load starts neither.

===============  ================================================================
Access           Effect in the D-cache and on its AXI master
===============  ================================================================
load, allowed    a hit returns its data, a miss allocates or joins an MSHR, whose
                 fill and victim write-back go out as usual
load, refused    reads the arrays and, on a hit, updates the LRU bit of its set.
                 It allocates and joins no MSHR, so no fill and no write-back is
                 started for it. The slot traps with LOAD_MPU
store, allowed   enters the store buffer at commit and drains into the D-cache
store, refused   never enters the store buffer, because its bundle does not
                 commit, so the D-cache never sees it
===============  ================================================================

Each slot is qualified by its own check. When one load of a bundle is refused
and the other misses on a line it may read, the allowed load still allocates
its MSHR in that EX2 cycle. If the allowed load is in slot 1, the bundle is
squashed for the replay first, as the trap order requires, and slot 2 traps
with LOAD_MPU when the bundle runs again. If the refused load is in slot 1, the
bundle traps at once. The fill of the slot 2 load is not cancelled. It
completes and installs its line like the fill of any abandoned bundle, so a
later load of that line can hit.

The check is on the access, not on the line. A line is 64 bytes and a region
granule 32 bytes, so the fill for an allowed access reads the whole line,
including a granule of it that the active set refuses. The bytes of that
granule are then held in the cache, but a load of them still traps, because
every load is checked. A dirty line is written back whole with every strobe
set, so the refused granule is written back with the bytes the fill read. No
refused store can change them. Memory that the core must never read or write,
such as the secure or device memory of another master, must therefore share
no 64-byte line with a granule that the core may access.

The check also covers only accesses made under the active set. A line that
allowed accesses brought in, or made dirty, under an earlier set is written
back when it is evicted or cleaned, whatever the active set says by then. To
keep a range that a new set refuses off the bus, software cleans and
invalidates it with a D-cache walk before the commit of that set.

The data checks end at the slot's cause in ``res_o`` and, through
``dc_load_use_o``, at the MSHR allocation in mz_dcache. The allocation
already waits for the EX2 tag compare, so the check adds no cycle to a load
hit or miss.

Ports of mz_mpu
---------------

================  =====  ==============================  ==========================================
Port              Dir    Type                            Use
================  =====  ==============================  ==========================================
creg_req_i        in     creg_req_t                      core-local register bus, block 0x2000
creg_rsp_o        out    creg_rsp_t                      answered in the cycle of the request
host_req_i        in     mz_hreg_req_t                   host register lanes, block 0x2000
host_rsp_o        out    mz_hreg_rsp_t                   answered in the cycle of the request
switch_req_i      in     logic                           MPU_COMMIT waits for the switch
switch_set_i      in     logic                           the set to make active
core_running_i    in     logic                           switch at once while low
core_switch_o     out    logic                           request to the commit stage
core_switch_i     in     logic                           the commit stage switches in this cycle
switch_done_o     out    logic                           pulse, the cycle after the switch
region_o          out    mz_mpu_set_t                    the active set, from flops and one mux
trace_o           out    mz_mpu_trace_t                  writes and switches, registered
================  =====  ==============================  ==========================================

Timing
------

The check is 16 magnitude compares of 27 bits on each side of the address,
then a 16-way priority choice. The data checks start at the EX2 address
register and end at the slot's cause in ``res_o``, which the commit point
reads in the same cycle. On the EX1 address sum the compares put 32 loads on
every address bit, and the buffer chains of that net delayed the DTCM request
in the same cycle. The LSU reads a registered copy of the active set, so no
path runs from ``region_o`` through the compares to the commit point. The
fetch check starts at a flop. Neither adds a cycle, so loads keep their
latency of two and fetch keeps one bundle per cycle.

The I-cache reads the fetch result only from the F2 flop, and it registers the
result of its prefetch checks, which start at the prefetch line register. No
compare therefore lies in front of an I-cache RAM enable or a read request.
The slack of these paths is given in the fetch note (Verification) and the
cache note (Timing).
