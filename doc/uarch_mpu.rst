MPU microarchitecture
=====================

The memory protection unit checks the instruction fetches and data accesses of
the core against a table of 16 regions. It holds two tables, the active set
and the shadow set. The checks read the active set, and only the shadow set
can be written, so a new table can be built while the old one stays in
force. ``MPU_COMMIT set=N`` makes set N active at one bundle boundary.

mz_mpu holds the registers, takes writes from the core and the host, and
switches the sets. The checks are instances of mz_mpu_check, each fed with the
active set from mz_mpu. Fetch has one, the LSU has one for each memory slot,
and the I-cache has two for its next-line prefetch.

Regions
-------

A region is a base, a limit and six permission bits. Base and limit have a
granularity of 32 bytes, and the limit names the last granule of the region.
A region covers ``BASE <= addr[31:5] <= LIMIT``. A region whose limit lies
below its base, or whose EN bit is clear, matches nothing.

The rule for one access is:

- Among the enabled regions that contain the address, the highest-numbered one
  decides. The access is allowed when that region grants the permission for
  the access type (R for a load, W for a store, X for a fetch) at the current
  privilege level, supervisor or user (STATUS.USER).
- Where no region contains the address, a supervisor access is allowed and a
  user access faults.

The accesses that the MPU checks are aligned and at most 16 bytes wide. An
access therefore lies in one granule and needs one check. The ITCM, the DTCM,
the core-local registers and DRAM are checked alike.

After a core reset set 0 is active. In both sets region 0 covers the whole map
(BASE 0, LIMIT 0xFFFF_FFE0) with all six permissions and EN set, and regions 1
to 15 are zero. Code that does not set up the MPU runs as if there were none,
in either mode. A set that is to restrict user code must clear or narrow its
region 0 before it is committed.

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
and are dropped on a write. Offset ``0x10C + 0x100 s + 16 r`` and all offsets
not in the table are reserved. A core access to a reserved offset traps with
LOAD_UNMAPPED or STORE_UNMAPPED, and a host access gets SLVERR.

Both sets can be read at any time. A write to a register of the active set is
dropped. A core store sees this like a write to any read-only register, and
the host gets OKAY. The check is made when the write reaches mz_mpu. A core
store that is still in the store buffer when MPU_COMMIT makes its set active
is dropped as well. Software must finish its writes before it asks
the AP for the commit.

Set switch
----------

MPU_COMMIT runs in the host sequencer. Set numbers above 1 fail with BAD_ARG.
For set 0 or 1 the sequencer raises a switch request with the set number and
waits. The switch then depends on the state of the core:

- While the core runs, the switch is a commit-stage event like an interrupt.
  mz_commit takes it after the next bundle that commits or traps, or at once
  when EX2 is empty. It flushes DE and EX1 and redirects fetch to the next PC,
  and all younger bundles are fetched and checked again against the new set.
  The redirect drops the queue, the F2 block and the loop buffers.
- While the core is held, mz_mpu switches at once.
- While the core-reset sequence runs (``quiesce_o`` of the sequencer), the
  sequencer holds the request back and ignores a done pulse. The core reset
  returns the MPU to set 0, and the request rises in the first cycle after the
  reset, when the core is held. The named set is active after the sequence.

The command ends one cycle after the switch. A commit that names the set
already active goes through the same steps.

The bundle at the boundary is checked against the old set for fetch and data.
Its fetch check was made in F1 and registered. Its data check is made in EX2
against a copy of the set that the LSU registers each cycle. The switch
flushes EX1, and EX2 holds no bundle in the cycle after a switch. Whenever EX2
holds a bundle, the copy equals ``region_o``, and the one-cycle switch of
``active_q`` cannot split the checks of a bundle between two sets.

Checks in the pipeline
----------------------

Each check compares the address with all 16 bases and limits in parallel,
picks the highest match, and reads the permission bit of that region for the
access type and privilege. All inputs of a check come from flops.

========  ================================================  ============================
Check     Address                                           Result
========  ================================================  ============================
fetch     F1 block address (a flop)                         registered into F2, marks all
                                                            four words of the block and
                                                            holds back an I-cache fill
prefetch  I-cache prefetch line, both granules, with the    registered, starts the
          fetch privilege                                   prefetch only when both allow
slot 1    EX2 address register, with STATUS.USER of the     EX2 cause of the slot, below
          bundle and the LSU copy of the active set         any LSU cause, and holds
                                                            back a D-cache MSHR
slot 2    as slot 1                                         as slot 1
========  ================================================  ============================

A 16-byte fetch block lies inside one 32-byte granule, and one fetch check
covers the whole block. Words from a loop buffer are checked on their F1
address like words from the ITCM. A buffered body is checked against the set
that is active when it is fetched, not against an older one.

The fetch result replaces only the cause of a word that has no FETCH_UNMAPPED
cause. In F2 the order of causes for one word is FETCH_UNMAPPED, FETCH_MPU,
FETCH_REGION, FETCH_BUS. The aligner reports the first faulting word of the
bundle.

The LSU keeps the MPU result apart from the cause of the slot. The register
probe still runs, and a reserved register offset still traps as UNMAPPED. The
cause of a slot in EX2 is the LSU cause where there is one, and otherwise
LOAD_MPU or STORE_MPU where the MPU refused the access. The commit point treats
it like any other memory cause. The bundle writes nothing, including its
address generator updates, and FADDR gets the data address. A load that the
MPU refuses may still read the DTCM or probe a register, which has no side
effect. A refused store does not enter the store buffer, because its bundle
does not commit.

Fetches and the bus
-------------------

A fetch that the MPU refuses makes no read on the cache AXI master. Two kinds
of I-cache read leave the core, and each is checked before it starts:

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
there without a bus access, and its words are marked FETCH_MPU. F2 takes a
refused I-cache block at once, without waiting for an answer, and does not
request a refused miss again. The rule also holds on wrong paths. A branch or
a wrong-path prediction into refused code reads nothing.

The check is made on the access, and a fill always reads a whole 64-byte line
of two granules. The fill for a permitted fetch also reads the other
granule of its line, even when the set refuses it. Those words then sit in the
cache, but a fetch of them is still refused, because each fetch is checked on
its address. A prefetch does not read a refused granule. Software that must
keep code off the bus should give its regions bounds on 64-byte lines (an even
BASE and an odd LIMIT). No line then mixes a granule that allows fetch with one
that refuses it.

Each check is made in the cycle before its fill or prefetch takes a line
buffer, and the read request can wait for the port after that. A fill that was
allowed before a set switch or a change of STATUS.USER is not stopped. It
completes and installs its line, and later fetches of that line are checked
against the new set. The check costs no cycle, because a permitted miss starts
its fill in the compare cycle.

Data accesses on the bus
------------------------

A data access that the MPU refuses does not reach the AXI master of the
D-cache. The D-cache looks up a DRAM load in EX1, before the check, but that
lookup only reads the tag and data arrays. The check is made in EX2, in the
cycle in which the D-cache compares the tags and allocates an MSHR for a miss.
The D-cache allocates or joins an MSHR only for a lookup whose ``load_use_i``
is set. The LSU sets ``dc_load_use_o`` for a slot only when the EX2 data of the
slot is needed and the check of that slot allows the load. Without an MSHR
there is no fill, and a victim is written back only when a filled line is
installed. A refused load therefore starts neither.

===============  ================================================================
Access           Effect in the D-cache and on its AXI master
===============  ================================================================
load, allowed    a hit returns its data, a miss allocates or joins an MSHR, whose
                 fill and victim write-back go out as usual
load, refused    reads the arrays and, on a hit, updates the LRU bit of its set.
                 No MSHR, fill or write-back. The slot traps with LOAD_MPU
store, allowed   enters the store buffer at commit and drains into the D-cache
store, refused   does not reach the D-cache
===============  ================================================================

The two slots are qualified separately. When one load of a bundle is refused
and the other misses on a line it may read, the allowed load still allocates
its MSHR in that EX2 cycle. If the allowed load is in slot 1, the bundle is
first squashed for the replay, as the trap order requires, and slot 2 traps
with LOAD_MPU when the bundle runs again. If the refused load is in slot 1,
the bundle traps at once. The fill of the slot 2 load is not cancelled. It
completes and installs its line like the fill of any abandoned bundle, and a
later load of that line can hit.

The check is on the access, not on the line. A 64-byte line holds two
granules, and the fill for an allowed access reads the whole line, including a
granule that the active set refuses. The bytes of that granule are then held
in the cache, but a load of them still traps, because each load is checked. A
dirty line is written back whole with all strobes set, and the refused granule
goes back with the bytes the fill read. A refused store cannot change them.
Memory that the core must not read or write, such as the secure or device
memory of another master, must share no 64-byte line with a granule that the
core may access.

The check also covers only accesses made under the active set. A line that
allowed accesses brought in, or made dirty, under an earlier set is written
back when it is evicted or cleaned, whatever the active set is by then. To keep
a range that a new set refuses off the bus, software cleans and invalidates it
with a D-cache walk before it commits that set.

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

A check is 16 magnitude compares of 27 bits on each side of the address,
followed by a 16-way priority choice. The data checks start at the EX2 address
register and end at the slot cause in ``res_o``, which the commit point reads
in the same cycle. Their path into the MSHR allocation through
``dc_load_use_o`` adds nothing, because the allocation already waits for the
EX2 tag compare.

The compares are kept off the EX1 address sum, because there each address bit
would drive 32 loads, and the buffer chains of that net would delay the DTCM
request in the same cycle. The LSU reads a registered copy of the active set,
and no path runs from ``region_o`` through the compares to the commit point.
The fetch check starts at a flop. Neither check adds a cycle. Loads keep their latency of two, and
fetch keeps one bundle per cycle.

The I-cache reads the fetch result only from the F2 flop and registers the
result of its prefetch checks, which start at the prefetch line register. No
compare lies in front of an I-cache RAM enable or a read request. The slack of
these paths is given in Fetch microarchitecture (Verification) and Cache
microarchitecture (Timing).
