D-cache
=======

mz_dcache holds data from DRAM (0x8000_0000 and up) for the two memory slots
of the core. It is 16 KB, two-way set associative with 64-byte lines and 128
sets, write-back and write-allocate. A load hit returns its data in EX2, with
the same timing as a DTCM load. A kernel whose buffers sit in DRAM thus runs at
TCM speed once its lines are in. Misses, write-backs and maintenance go out
through the 128-bit AXI4 master port of the D-cache (``axi_req_o``).

Organization
------------

============  ==============================================================
Field         Address bits
============  ==============================================================
tag           31:13
set           12:6
row           5:4 (one row is 16 bytes, one AXI beat)
column        3:2 (one 32-bit macro column)
============  ==============================================================

Tags, valid and dirty bits and one LRU bit per set are flops. The data array
is 2 ways x 4 columns, each an mz_ram_sp of 512 x 32 (two fakeram7_256x32
macros) addressed by ``{set, row}``. A row of one way is the four columns
side by side, and one AXI beat is one row write.

The tags hold 4,864 bits (128 sets, 2 ways, 19 bits), which is past the
4,096 bits we allow an array in flops. They are kept in flops because up to
five readers look at different sets in one cycle:

- the EX2 lookup of each load slot, on its registered address
- the store port, whose hit decides ``store_gnt_o`` in the cycle of the
  request
- the walk, at the set it visits
- the installer, which takes the tag of the victim as the address of its
  write-back when it starts

mz_ram_sp has one port and returns its data in the next cycle. Behind it the
tags would need a copy for each reader, and each copy two macros, because a
lookup needs both ways at once and 38 bits do not fit one 32-bit word. Each
install would write all copies. The loads could read their copies in EX1
beside the data array, but the store port would need one more cycle for each
DRAM store it drains, unless the store buffer sent the address of its next
head a cycle early. We keep the flops.

Loads
-----

The LSU sends a DRAM load to the D-cache in EX1 in place of a DTCM request.
The load reads its columns (one for 32 bits and less, two for 64 bits) in
both ways, and the tags are compared in EX2 on the registered address. The
result in EX2 is one of:

=========  ==================================================================
Result     Effect
=========  ==================================================================
hit        data of the hit way, merged with forwarded store bytes as for
           the DTCM
miss       the LSU marks the slot for replay, and the D-cache allocates or
           joins an MSHR when ``load_use_i`` is set
error      the MSHR of the line holds a failed fill, the load traps with
           LOAD_BUS
=========  ==================================================================

The LSU sets ``load_use_i`` in EX2 for a load whose data it needs and which
the MPU allows. A lookup without it reads the arrays and updates LRU on a
hit, but it allocates and joins no MSHR and starts no fill or victim
write-back (MPU microarchitecture, Data accesses on the bus).

A load that is refused a column is replayed from EX2 in the next cycle while
EX2 is held, as a refused DTCM load is. A column is refused when:

- slot 1 reads the same column at another row (slot 1 wins)
- the fill installer, the victim reader or the maintenance walk uses the
  column in that cycle
- a store read-modify-write writes the column back in that cycle

Replay
------

A bundle with a missing load is squashed at commit. It writes nothing, makes
no retire record and is fetched again from its address. Issue waits
(``replay_wait``) until each MSHR that a load of the squashed bundle allocated
or joined holds the beat of that load, or has failed. A load that found no
free MSHR makes issue wait until an MSHR is freed or the walk that held it
ends. The bundle then runs again. A load whose line is still in an MSHR is
answered from the line buffer once its beat is in. This counts as a hit, and
the rest of the fill and the install do not delay it. A load of a failed fill
traps with LOAD_BUS.

Replay has a lower priority than a fetch cause and ILLEGAL, and slot 1 comes
before slot 2. The trap order of the instruction set is thus kept. An
interrupt may be taken while issue waits. The interrupt entry then flushes the
LSU, which abandons the squashed bundle and frees the MSHRs it left in the
error state.

Stores
------

Committed DRAM stores enter the store buffer like DTCM stores, within the
limit on DRAM entries given in Memory microarchitecture (Store buffer).

DRAM entries drain through a store port of the D-cache, one per cycle, and
only from the oldest two entries. A DRAM store therefore cannot pass an older
store to the same address or an older register store. The tags are looked up
in the drain cycle.

=====================  =====================================================
Case                   Drain
=====================  =====================================================
hit, whole columns     written in the grant cycle, the line becomes dirty
hit, partial column    read in the grant cycle and written back merged in
                       the next cycle, with the column locked (Design
                       review, DR-9)
hit, a granted EX1     the entry waits, and after a second such refusal it
load on its columns    goes ahead of the loads on those columns until it is
                       taken
miss, MSHR free or     store bytes merged into the MSHR line buffer, the
the line in an MSHR    entry leaves the buffer
miss, no MSHR, or the  the entry waits
line in a walk range
or being installed
miss that needs a new  the entry waits, and from the next cycle it goes
MSHR while an EX2      ahead of the loads until it is taken
load may take one
=====================  =====================================================

Writes to the data array cover whole 32-bit columns. A narrower store is
therefore merged by the read-modify-write above and does not rewrite the other
bytes of its column.

A hit store refused for a load on its columns sets ``store_clashed_q``. If
it is refused for that reason again while it waits, it sets
``store_ahead_q`` and its columns are registered beside the flag. While
``store_ahead_q`` is set, EX1 loads that use one of those columns are refused
and retry. A refused hit store is therefore taken by the second cycle after
its refusal in which the install engine is idle, no read-modify-write is
pending and no walk decides its set (Design review, R-18). We wait for the
second refusal because a store mostly finds a free column in the next cycle,
and ``fir64_dram`` then loses no cycle. The flags only remove load grants and
hold no store address bit, so the path from ``store_req_i`` to
``store_gnt_o`` is unchanged.

The store port compares its tag with every entry, and its set index then
selects among the results through a one-hot AND-OR. The path from
``store_req_i`` to ``store_gnt_o`` thus holds no tag mux, which matters because
it has only the time between the two port budgets. A granted store sets the
dirty and LRU bits from the result of their own entry. The EX2 lookups keep a
set mux ahead of the compare, because their addresses come from flops.

The store grant does not wait for the EX2 tag compare of the loads. The MSHRs
decide it on their registered state, the store address, the walk range and
the EX2 addresses, so a store that needs a new MSHR is refused in a cycle in
which an EX2 lookup whose data is used (``load_use_i``) may allocate:

- the lookup is in the set of the store, or
- the lookups could take every free MSHR. The loads take the lowest free
  MSHRs and the store the highest, so one more free MSHR than lookups is
  enough.

A store that was refused for this reason goes ahead of the loads from the
next cycle until it is taken. It keeps that place while it waits and is
taken in the first later cycle in which it has room. A store has room when an
MSHR still filling its line can take it, or when an MSHR is free and a way of
its set is claimed by no MSHR, outside a walk range. The loads see the MSHR
and the set of a store ahead of them as taken, whether the store hits or not,
because its tag hit comes too late for them. A load miss to the line of that
store joins its MSHR, and a load miss that finds no MSHR left waits as
described in Replay. A store that hits, or that joins an MSHR already holding
its line, is never refused for this reason.

MSHRs
-----

There are 4 MSHRs. Each holds the line address, the victim way, a 64-byte
line buffer with a byte mask of store data, the returned beats and the
state. A miss to a line that an MSHR already holds joins it. Misses to other
lines proceed under earlier misses, and hits proceed under all of them.

A fill is a wrapping burst of 4 beats that starts with the beat of the first
missing access. Each beat is written into the line buffer under the store
mask, so store bytes win. After the last beat the installer:

#. claims a write-back buffer entry when the victim is valid and dirty,
#. invalidates the victim tag and reads its four rows into that entry,
#. writes the four rows of the new line,
#. sets the tag valid, dirty when the MSHR holds store bytes, and updates
   LRU.

The victim way is chosen at allocation. It is an invalid way that no MSHR
claims, else the LRU way, or the other way when an MSHR already claims the LRU
way. A third miss to one set waits. Only one line is installed at a time, and
a fill waits to be installed while a store read-modify-write is in its write
cycle.

MSHRs whose fills are complete are installed in turn, starting with the MSHR
after the one installed last and wrapping from MSHR 3 to MSHR 0. A ready MSHR
therefore waits for at most three installs of other MSHRs, however often those
MSHRs are refilled. An install takes 4 cycles, or 8 when the victim is dirty,
and an install with a dirty victim also waits for a free write-back buffer
entry.

Write-back
----------

The write-back buffer has 2 entries of one line. An entry issues an INCR
burst of 4 beats from the line base, and is freed by its B response. A fill
whose line has a write-back waiting for its B response does not issue its
read until the response has come, and the read cannot overtake the write.
Writes of one line therefore reach DRAM in program order. A line is written
back only when it is dirty.

AXI master
----------

==========  ===================================================================
Item        Value
==========  ===================================================================
IDs         fill of MSHR m on ARID 8 + m, write-back entry e on AWID 12 + e
fill        ARLEN 3, ARSIZE 16 bytes, WRAP, address of the critical beat
write-back  AWLEN 3, AWSIZE 16 bytes, INCR, line base, all strobes set
AxCACHE     0011, AxPROT 000, AxLOCK 0
==========  ===================================================================

No two transactions with one ID are outstanding, and responses may return in
any order. W beats follow the order of the AW addresses, one burst at a time.

Maintenance
-----------

Software cleans, invalidates or cleans and invalidates the lines of an address
range through the D-cache registers. A write to DC_CMD starts a walk. The walk
first waits until no MSHR holds a line in the range (Design review, R-1).
The check is registered and counts only from the second cycle of the wait,
so the wait takes at least two cycles. The walk then visits one set per
cycle, from the set of DC_START, for as many sets as the range has lines and
at most 128. For each way whose valid line lies in the range:

=====================  ==========================================
Operation              Effect on a line in the range
=====================  ==========================================
CLEAN                  a dirty line is written back and stays
                       valid and clean
INVALIDATE             the line is dropped, dirty data is lost
CLEAN_INVALIDATE       a dirty line is written back, then dropped
=====================  ==========================================

A line to write back takes a free write-back buffer entry, and the walk may
stall on it. While the walk runs, no MSHR is allocated for a line in the
range. A load of the range is replayed, and a store waits in the buffer.
DC_STATUS shows the progress of the walk. BUSY stays set after the last set
until the write-back buffer entries that were in use at that point have their
B responses, which covers all write-backs of the walk. A write to DC_CMD while
BUSY is set is ignored. A store to the range that drains after the walk passed
its set may make the line dirty again, which is the order of the program.

Core reset
----------

When the core-reset sequence quiesces the core and the store buffer is empty,
the D-cache waits for its MSHRs and then cleans all lines with a walk over all
sets. It reports idle to the sequence once the walk is done, all write-backs
have their B responses and no MSHR is filling. Only then is the core reset
asserted (Design review, DR-4 and R-1). The reset clears the tags, MSHRs,
write-back buffer and registers, and leaves the data array as it is.

Errors
------

A fill fails when any of its beats has a response other than OKAY. The line
is not installed, and the MSHR is handled as follows:

- An MSHR with store bytes sets DC_ERR.PENDING with the line address in
  DC_ERR_ADDR, which raises ``bus_err_irq_o`` (interrupt source 26). The store
  is reported, not retried, and is no longer owed to DRAM (Design review,
  R-4).
- An MSHR that a squashed load waits for stays in the error state, and the
  replayed load traps with LOAD_BUS and the load address (Design review,
  DR-2).
- Otherwise the MSHR is freed. An MSHR in the error state is freed at the
  next commit, or when a flush that is not a replay abandons the squashed
  bundle, because no squashed load waits for it after either.

A write-back whose B response is not OKAY sets DC_ERR.PENDING with the line
address and DC_ERR.WB. The data of the line is lost.

Registers
---------

The registers DC_START, DC_END, DC_CMD, DC_STATUS, DC_ERR and DC_ERR_ADDR at
0x3800 of the core-local space are given in Interface specification (D-cache
registers). Like all core-local registers they answer on the core-local bus
in the cycle of the access, and reads have no side effect.

Ports
-----

=====================  =====  ====================  ===========================================
Port                   Dir    Type                  Use
=====================  =====  ====================  ===========================================
load_req_i             in     mz_dc_load_req_t x2   load lookup of each slot in EX1
load_rsp_o             out    mz_dc_load_rsp_t x2   grant in EX1, hit, error and data in EX2
load_use_i             in     logic x2              EX2, the LSU needs the data (no forwarding)
                                                        and the MPU allows the load
store_req_i            in     mz_dc_store_req_t     DRAM store drained from the store buffer
store_gnt_o            out    logic                 the store was taken this cycle
flush_i, replay_i      in     logic                 LSU flush, and whether it is a replay
commit_i               in     logic                 the bundle in EX2 commits
replay_wait_o          out    logic                 issue waits for a fill
clean_all_i            in     logic                 core-reset sequence asks for the clean
idle_o                 out    logic                 clean done, MSHRs and AXI idle
creg_req_i             in     mz_creg_req_t         cache control block
creg_rsp_o             out    mz_creg_rsp_t
axi_req_o              out    mz_axi128_req_t       AXI4 master, IDs 8 to 15
axi_rsp_i              in     mz_axi128_rsp_t
bus_err_irq_o          out    logic                 DC_ERR.PENDING, interrupt source 26
=====================  =====  ====================  ===========================================

Verification
------------

``make test-dcache`` runs ``tb_dcache`` at seeds 1 to 3 and fails unless each
run prints PASSED. Seed 1 runs without errors, and seeds 2 and 3 fail all
fills of one line and all write-backs of another. The testbench keeps its
models apart from the design. It looks inside it to check that all MSHRs are
free at the end. In the store pressure phases it reads the tags, the MSHR
states and the install engine to tell when a store has room.

=================  ===========================================================
Part               Content
=================  ===========================================================
driver             Bundles of one or two loads of each size, held and asked
                   again while refused, squashed on a miss with
                   ``replay_wait`` honoured, and abandoned at random by a
                   flush that is not a replay. Loads that the MPU refuses go
                   to 4 lines reserved for them with ``load_use_i`` low,
                   alone or beside an allowed load, and trap in slot order.
                   A store buffer of 6 entries drains through the store
                   port. DC_CMD walks with random ranges run during traffic.
byte model         Program-order memory, with each load byte checked unless a
                   buffered store covers it. The history of each byte is
                   kept, and a write-back that carries an older value than
                   the previous write-back, or a value never stored, fails.
AXI memory         Random ready on all channels, random latency, R beats
                   interleaved across IDs, and SLVERR on fills and
                   write-backs of chosen lines. It checks the burst form,
                   IDs 8 to 13, one transaction per ID, valid held with a
                   stable payload, no read of a line whose write-back has no
                   B response, and no AR or AW of a refused line.
errors             LOAD_BUS only for a failing line and no hit on it, no hit
                   or error on a refused line, at most 40 replays of one
                   bundle, DC_ERR_ADDR always a failing line, and interrupts
                   raised when stores hit a failing fill.
directed           CLEAN_INVALIDATE of all pool lines, then DRAM compared
                   with no write left outstanding once BUSY falls. Lines are
                   brought in clean, changed in DRAM behind the cache,
                   invalidated and then loaded again.
store pressure     4,000 cycles in which stores of 5% of the bundles miss in
                   32 sets while both slots look up the sets of the next
                   stores to drain in 90% of the cycles. Bundles with a miss
                   are abandoned and the rest are checked against the byte
                   model. A store refused with room must be granted in the
                   next cycle in which it has room, no refused store may be
                   left waiting, and at least one refusal must occur.
hit store          3,000 cycles in which 30% of the bundles store to 4
                   resident lines. Each slot loads in 90% of the cycles, and
                   85% of its loads read the whole row of the store at the
                   head of the buffer. A hit store refused for a load on its
                   columns may be passed over in one later cycle with room
                   and must be taken in the next. At least one such refusal,
                   and one store passed over once, must occur.
end                The core-reset clean must report idle, DRAM must equal
                   the stores of the program, and after a reset loads read
                   them.
=================  ===========================================================

====  ============================================================  ======
Seed  Traffic of one run                                            Result
====  ============================================================  ======
1     12,808 loads, 1,593 replays, 568 answered from a line         pass
      buffer, 227 refused (21 beside an allowed miss), 126 walks,
      2,667 fills, 1,615 write-backs
2     12,123 loads, 182 LOAD_BUS traps, 148 bus error interrupts,   pass
      217 refused, 278 failed fills, 57 failed write-backs
3     12,218 loads, 123 LOAD_BUS traps, 143 bus error interrupts,   pass
      228 refused, 262 failed fills, 58 failed write-backs
====  ============================================================  ======

The loads include those of the two store pressure phases. The store miss
phase gave these figures:

====  ===============  =================  =================  ============
Seed  EX2 lookups      Stores that took   Refused with room  Longest wait
      (missed)         a new MSHR         and granted later  (cycles)
====  ===============  =================  =================  ============
1     4,689 (115)      110                69                 1
2     4,404 (110)      126                86                 1
3     4,771 (342)      108                78                 1
====  ===============  =================  =================  ============

No refused store miss was passed over in a cycle with room. An earlier form
of the phase aimed the loads at lines that miss in most cycles. It refused only
7 to 19 stores a seed, because the installs of those misses kept the loads out
of EX2 when an MSHR was freed.

The hit store phase gave these figures:

====  ===========  ======================  =================  ============
Seed  EX2 lookups  Hit stores refused for  Passed over once,  Longest wait
                   a load, granted later   then taken         (cycles)
====  ===========  ======================  =================  ============
1     3,524        812                     768                2
2     3,482        808                     771                9
3     3,476        826                     786                10
====  ===========  ======================  =================  ============

No hit store was passed over in a second cycle with room, so the longer waits
are cycles in which the install engine ran.

Hand-planted faults made the testbench fail as follows:

======================================================  ==================================  ======
Fault                                                   Failure                             Seeds
======================================================  ==================================  ======
read-modify-write that rewrites its whole column        write-back history                  1 to 3
fill that does not wait for the write-back of its line  AXI order check                     1 to 3
line buffer that answers one beat early                 load data                           1 to 3
MSHRs that ignore ``load_use_i``                        AR of a refused line                1
refused store that never goes ahead of the loads        store pressure phase, on the bound  1 to 3
                                                        and on the assertion
                                                        ``store_taken_when_free`` of
                                                        mz_dcache_mshr
loads that ignore ``store_ahead_q``                     assertion                           1 to 3
                                                        ``hit_store_taken_when_free``
======================================================  ==================================  ======

The hit store phase also fails at all three seeds on the RTL without
``store_ahead_q`` (longest waits of 106 to 157 cycles).

The assertion ``hit_store_taken_when_free`` follows a refused hit store in
two flops of the simulation-only section, one set at the refusal and one at
the first later cycle with room. Verilator 5.052 matches a ``[*0:$]``
repetition even where its operand is false, and the earlier form of the
check with two such repetitions fired in ``dcache_store_random`` on stores
that were taken in time.

In the lockstep suite ``dram_smoke`` stores over 28 KB of DRAM and reads it
back with two loads per bundle. Lines are thus evicted dirty and filled again.
Each load is compared with the reference model. The test does not use the
D-cache registers.

Timing
------

``make synth UNIT=mz_dcache`` (ORFS Yosys, OpenSTA at the WC corner, no
placement, 30 % port budgets) gave these figures before the change of the
store grant described below. The whole unit has not been synthesized since.

=============================  ===============================================
Item                           Result
=============================  ===============================================
cells, area                    92,563 cells, 17,075 um2 with the 16 macros
flops                          9,491
worst setup slack              121.2 ps, ``store_req_i`` to ``store_gnt_o``
                               (port budgets on both ends, 22 cells)
worst register to register     1,084.4 ps slack, the EX2 set of slot 1
                               through the tag compare and the MSHR
                               allocation into an MSHR state register
worst hold slack               58.5 ps
=============================  ===============================================

The store port is offered an MSHR whether or not its line hits. The hit only
gates the update and picks the grant at the end, and the tag compare and the
offer run side by side. With the offer gated by the tag hit, the path ran
from the store line through the two walk range compares into the MSHR offer
and then through the buffer tree of the MSHR update to ``store_gnt_o``. It
missed by 87.4 ps (92,410 cells, 28 cells on the path), and had 49.5 ps of
slack before the install order of Design review, R-14. The ungated offer adds
no cycle and no state.

The MSHRs decide their part of the grant without the EX2 tag compare of the
loads (Stores). Through the load allocation, that compare left the grant
about 18 ps at 16 KB, and ``make synth UNIT=mz_dcache_mshr`` failed at
``store_gnt_o`` by 10.5 ps. In mz_dcache the array enables and the tag
updates of a store hit take the hit of each way, and the read-modify-write
registers are loaded in every cycle outside the write cycle, so the hit that
selects the grant is not shared with their wide fanout. ABC is given the
clock period without the port budgets and does not see this path as
critical, so it buffers a shared hit freely. The figures of the reduced runs
are given in Implementation (Reduced runs).

Limits
------

- Two loads of one bundle meet on a column whenever bit 3 of their addresses
  is equal and their rows differ. On the DTCM they meet only when they share
  one of eight banks, so a kernel that reads two DRAM buffers at once sees
  more slot 2 replays than the same kernel on the DTCM.
- While a line is installed or a walk reads a dirty line, all DRAM loads are
  refused, for up to 8 cycles.
- A DTCM store behind two DRAM stores that wait for an MSHR waits with them.
  The two kept entries let the first TCM stores of the handler commit, but
  not drain.
- A load partly covered by a buffered DRAM store waits for that store to
  drain, which may wait for an MSHR and thus for DRAM. When a DRAM store of
  the same bundle found no room in EX1, the bundle is squashed once the load
  is free, and it issues again without waiting for a further drain (Memory
  microarchitecture, Store buffer).
- When a failed fill and a failed write-back end in one cycle, DC_ERR_ADDR
  keeps the line of the fill.
