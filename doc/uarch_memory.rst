Memory microarchitecture
========================

The load/store unit (mz_lsu) turns the two memory operations of a bundle into
DTCM reads, D-cache lookups, core-local register accesses and store buffer
entries. The TCM block (mz_tcm) holds the ITCM regions and the DTCM banks and
serves the fetch port, the two core data ports and the 128-bit system port in
each cycle. mz_sys_arb merges the host, DMA and debug requesters onto the system
port. Their behaviour at the ports is given in Interface specification.

LSU pipeline
------------

Slot 1 uses core port 0 and slot 2 uses core port 1. Both slots do the same work
in the same stages.

EX1
  The address is formed as ``base + K`` or as ``AG.BASE + AG.INDEX``, and the
  new index is computed beside it. The address is classified, checked for
  alignment and privilege, and a DTCM load is put on its core port in the same
  cycle, so the macro takes the address at the EX1/EX2 edge. The request valid
  does not wait for the sum, because the DTCM window is tested on the two
  operands beside the add. The D-cache request and the DTCM load offset take the
  EX1 sum, or the EX2 address while EX2 is held. The load is also compared with
  the store buffer and with the stores of the bundle in EX2. All reasons to
  hold are known by the end of EX1 and go into the ``ex2_hold_o`` flop.

EX2
  The DTCM row arrives from the macro, forwarded bytes are merged over it, and the
  result is shifted and extended. The MPU checks the registered address against
  a copy of the active set that mz_lsu registers each cycle. ``res_o``
  carries cause, address and data when ``ex2_hold_o`` is low. The bundle
  commits at the end of EX2, and its stores then enter the store buffer.

The result of a load narrower than 64 bits is in bits 31:0 of ``res_o.rdata`` with
bits 63:32 zero.

We classify addresses with ``addr_target`` from mz_pkg. A DRAM load takes the
same path as a DTCM load, with the D-cache in place of the DTCM bank, and its
EX2 result is data, a miss or a failed fill. A miss marks the slot for replay
and the bundle is squashed at commit. A failed fill gives LOAD_BUS. Both are
described in D-cache (Replay, Errors). Causes are decided in this order:

#. misaligned (LOAD/STORE_MISALIGNED)
#. bad target, which is ITCM, unmapped space or a core-local register access
   that is not 32 bits (LOAD/STORE_UNMAPPED)
#. core-local register in user mode (PRIVILEGE)
#. core-local register at a reserved offset, found by the EX2 probe below
   (LOAD/STORE_UNMAPPED)

An MPU refusal (LOAD/STORE_MPU) counts only where none of these applies.

The unit is split into the modules below. mz_lsu keeps all flops of the EX2
state and instantiates the others, and mz_lsu_ex1 and mz_lsu_port hold no
flops. The slot record that EX1 hands to EX2 and the byte merge are declared
in mz_lsu_pkg.

================  ==============================================================
Module            Contents
================  ==============================================================
mz_lsu            EX2 state and hold, forwarding from the store buffer and the
                  EX2 stores, D-cache replay wait, MPU checks of both slots,
                  EX2 results
mz_lsu_ex1        address add, DTCM window on the operands, target, cause, byte
                  mask and shifted store data
mz_lsu_port       port address, port claims, drain choice, DTCM requests,
                  D-cache load and store requests, register probe and
                  register drain
mz_agu            AG registers and the EX1 index update
mz_store_buffer   entries, heads, removal and lookups
================  ==============================================================

Address generators
------------------

mz_agu holds BASE, LEN, STRIDE, INDEX and the AGBREV bits. INDEX has two copies.
The speculative copy is read in EX1 and written when a bundle leaves EX1. The
committed copy is written when the bundle commits. An EX2 flush copies the
committed indexes, including those of a bundle that commits in the same cycle,
into the speculative copy. An EX1 flush does not reach the LSU, and a
mispredicted branch therefore keeps the index updates of its bundle.

EX1 does not select the registers with the AG number of ``op_i``. mz_lsu
keeps a copy of the AG number and ``use_ag`` of each slot, which mz_core
takes from the decoded bundle (``ag_next_i``, ``use_ag_next_i``). The copy is
loaded whenever ``ex2_hold_o`` is low, at the same edges as the EX1 operation
register of mz_issue, so the select of 129 bits per slot and the choice of
the add operands start at a flop. The assertion ``ag_copy_current`` checks
that the copy matches ``op_i`` for every valid memory operation.

The three candidates of a modulo update (``t``, ``t - L`` and ``t + L``) are
summed in parallel and one of them is chosen after the compare of ``t`` with
``L``. This keeps the update within one add, one compare and a mux, and an AG
used in back-to-back bundles sees its new index in the next cycle. MTC writes at
commit go to both copies. MFC reads the committed values.

Store buffer
------------

The store buffer has 8 entries of one 64-bit row each, with a byte mask and a
flag for core-local registers. Entries are kept oldest first in a shifting
queue, and the position of an entry gives its age.

- Up to two stores enter at commit, slot 1 before slot 2. Slot 2 therefore
  provides a byte that both write.
- A bundle leaves EX1 only when its stores will find room. The check counts the
  entries in use, the stores of the bundle in EX2 and the stores of the bundle
  in EX1, without counting drains. It can hold one cycle more than needed but
  cannot overflow.
- Up to two entries drain per cycle to different DTCM banks. Entry 0 drains
  first. Entry 1 may drain with it or ahead of it only when both are DTCM stores
  in different banks, or when one of the two is a DRAM store and the other a
  DTCM store. This keeps stores to one address in order.
- A DRAM entry drains to the D-cache store port, one per cycle, from entry 0,
  or from entry 1 when entry 0 is a DTCM store.
- A register store drains from entry 0 only, over ``creg_req_o``, and cannot
  pass an older DTCM store.
- Drains are chosen from registered state only and do not wait for the EX1
  address add. Beside an EX1 bundle a drain uses a port that no load of the
  bundle claims, and port 0 only when port 1 has no load either. A drain that
  meets a load on one bank is thus the one refused. Beside a held EX2 the load
  addresses are registered, and a drain avoids their banks.

DRAM stores may hold at most 6 entries, which keeps two for TCM and register
stores (Design review, DR-5). The EX1 check counts the DRAM entries in use and
the DRAM stores of the bundles in EX1 and EX2. A bundle whose DRAM stores do not
fit is not held, because the entries it waits for may wait for DRAM. Its store
slot is marked for replay, the bundle is squashed at commit, and issue waits
until a DRAM entry has left the buffer since the check in EX1. A bundle held in
EX2, for example by a partial overlap, may see entries leave before it is
squashed. It then issues again at once, because the buffer may hold no DRAM
entry whose drain could end the wait.

Forwarding and partial overlap
------------------------------

A DTCM load in EX1 is compared by row address and byte mask with each buffer
entry and with the stores of the bundle in EX2, which are the youngest. For each
byte the youngest covering store wins.

============================  ===========================================
Outcome                       Action
============================  ===========================================
no byte covered               the DTCM row is used as read
every byte covered            the forwarded bytes are used, the read is
                              not needed even if it was refused
some bytes covered            EX2 is held until no buffer entry covers
                              any byte of the load, then the row is read
                              again
============================  ===========================================

A load waiting on a partial overlap claims neither a port nor a bank, to let the
stores it waits for drain. It reads the row in the first cycle in which no entry
overlaps it. A drain that is a read-modify-write keeps its bank locked in the
following cycle, and that read is refused and replayed until the write-back is
done.

Bank conflicts and replay
-------------------------

A core request is granted in its cycle when its bank is free. A slot whose read
is refused is replayed from EX2 in the next cycle while EX2 is held, and the
replay is repeated until it is granted. EX1 presents no request while EX2 is held.

================================  ==========================================
Refusal                           Cause
================================  ==========================================
slot 2 on the bank of slot 1      port 0 wins on one bank
write-back cycle of a bank        a read-modify-write locks the bank
bank claimed by the system port   a system request reached its wait bound
================================  ==========================================

Data of a read that arrives while EX2 is still held is kept in a per-slot
register until the bundle leaves EX2.

Core-local registers
--------------------

A register load, and a register store as a probe for a reserved offset, use
``creg_req_o`` in a held EX2 cycle once the store buffer holds no TCM or
register store. At that point all older TCM and register stores are done, while
older DRAM stores may still wait for an MSHR. A register access therefore does
not wait for DRAM. The probe is a read, which has no side effect on this bus.
The first EX2 cycle of a bundle with a register access is always held. One
access therefore costs at least one cycle, and two accesses in one bundle take
one cycle each. Register writes are drained from the store buffer later.

Hold causes
-----------

``ex2_hold_o`` is a flop. It is set at the end of EX1, and again at the end of
each held EX2 cycle, for any of:

- a DTCM read refused on its port (bank conflict, write-back cycle or system
  claim), or a D-cache lookup refused on a column
- a load partly covered by older stores
- a core-local register access that is not done yet
- too few free store buffer entries for the stores of the bundle

TCM organization
----------------

================  ==================================  =================  =====
Memory            Organization                        Macro              Count
================  ==================================  =================  =====
ITCM              4 regions x 2048 rows x 128 bits    fakeram_256x128    32
DTCM              8 banks x 2 halves x 2048 x 39      fakeram7_2048x39   16
================  ==================================  =================  =====

Each ITCM region is one mz_ram_sp of 2048 x 128, which maps to 8 macros. A DTCM
bank is two 32-bit halves, each one mz_ram_sp of 2048 x 39 with the 7 spare bits
written as zero. Bank b holds the rows at byte offsets with ``offset[5:3] = b``,
and the row inside the bank is ``offset[16:6]``. A 128-bit system access uses
banks 2k and 2k+1 with ``k = offset[5:4]``, and only the banks whose byte enables
are not all zero when it writes.

DTCM arbitration
----------------

Per bank and cycle, the first of these takes the bank:

#. the write-back of a read-modify-write started in the previous cycle
#. the system port, when the bank is claimed for this cycle
#. core port 0
#. core port 1
#. the system port

The macros have no write mask. A write whose mask covers a whole 32-bit half
writes that half at once. A half with a partial mask is read in the grant cycle
and written back, merged, in the next cycle, and the whole bank is locked for
that cycle. Nothing can reach the bank between the read and the write-back.
Each read-modify-write is therefore atomic, and a host byte and a core byte of
one word both survive. The system port takes no new request in the write-back
cycle of its read-modify-write, which limits the trace to one system write per
cycle.

These are the rules that the store path model checks (Model checking of the
memory protocols, store path rules 11 and 12). The RTL locks the whole bank
where the model locks one row, and a register store may drain in the
write-back cycle of an older DTCM read-modify-write. Both take effect at the
same clock edge and the bank is locked in that cycle. No reader can therefore
see the register write before the store.

Starvation bound
~~~~~~~~~~~~~~~~

The TCM counts the cycles in which the request on the system port is refused. A
request is not refused once it has waited 4 cycles and is granted at the latest
in the fifth cycle after it appeared. For the DTCM the banks are claimed two
cycles ahead:

============  =====================================================
Cycle         Event
============  =====================================================
0, 1, 2       request refused, the third refusal sets the claim flop
3             ``dtcm_sys_claim_o`` shows the banks, a core
              read-modify-write that would write back in cycle 4 is
              refused, the request may still be refused
4             the banks belong to the system, core requests to them
              are refused, and the request is granted
============  =====================================================

A claim whose request was granted in cycle 3 is kept for cycle 4 anyway and only
costs the core a replay. The bound needs a starvation limit of at least 2, which
the module checks.

ITCM regions
------------

Each region is LOADING, SEALED or LIVE and resets to LOADING. ``region_set_i``
writes a state, which takes effect in the next cycle. Only a fetch from a LIVE
region reads its RAM. Any other fetch is answered in the next cycle with
``live`` low and data zero, and it does not compete with the system port.
System writes reach only LOADING regions, and fetch and system writes therefore
do not meet on a RAM. A system read of a LIVE region loses to a fetch of the
same region until it has waited 4 cycles. It then wins, and that fetch gets no
response (``valid`` low in the next cycle) and must be fetched again.

A system write with a partial mask is a read-modify-write of the 128-bit row,
atomic in the same way as in the DTCM.

System port
-----------

Each request is answered exactly one cycle after its grant. Responses are
therefore in order without a queue.

======================================  ======  ======
Access                                  Read    Write
======================================  ======  ======
ITCM region 0 to 4, LOADING             OKAY    OKAY
ITCM region 0 to 4, SEALED or LIVE      OKAY    SLVERR
region 4 past ``itcm_ways_i * 8 KB``    DECERR  DECERR
DTCM                                    OKAY    OKAY
anything else                           DECERR  DECERR
======================================  ======  ======

Region 4 is a fifth region of mz_itcm whose RAM lies in the converted I-cache
ways. Its requests leave mz_tcm on ``region4_req_o`` with the row at byte offset
bits 14:4, and the data comes back on ``region4_rdata_i`` one cycle later. The
region states, the read-modify-write and the arbitration with fetch are thus
the same as for regions 0 to 3. A fetch past the converted size returns ``live``
low. Errors are granted at once and touch no RAM. Because the host decodes its
registers itself, the register space reaches the system port only by mistake and
gets DECERR.

``sys_write_o`` traces each system write into the DTCM in the cycle it reaches the
banks. That is the grant cycle for a write of whole halves and the write-back
cycle for a read-modify-write.

mz_sys_arb chooses among the valid requesters in round-robin order, starting
after the last one granted. A refused request stays on the port until it is
granted, because the TCM counts its wait and claims banks for it. A small queue
remembers the requester of each granted request and routes the responses back in
order.

Resets
------

mz_tcm and mz_sys_arb are in the system reset domain. The reset clears the
region states to LOADING, the wait count, the claims and all pending
write-backs, and it keeps all grants low. No transfer is taken while it is
asserted. The grants are held by a flop in mz_tcm and one in mz_dtcm that the
reset clears and the first clock after it sets, because the reset net must reach
only reset pins. A request in the first cycle after the reset is therefore
refused once. At the top no request can arrive in that cycle, since each
requester is released by the same reset and drives its valid from a flop. RAM
contents are not reset. A read-modify-write whose write-back falls into a system
reset is lost, together with the requester that issued it.

mz_lsu is in the core domain. The core-reset sequence lets the store buffer drain
before it asserts the reset, and no committed store is lost. The reset clears the
AG registers, the store buffer count and the EX2 state.

Verification
------------

``make test-mem`` runs the unit testbenches. Each runs three fixed seeds with a
cycle watchdog, from random initial flop and RAM values, and the target exits
non-zero when any run mismatches.

tb_tcm checks both TCMs against a golden byte model in which each access
takes effect at its grant. It covers:

- random traffic on the fetch port, both core ports and the system port
- each store size at each offset with neighbours read back, from the core
  ports (DTCM) and the system port (DTCM and ITCM)
- a host byte and a core byte of one word at each offset in time from -6 to
  +6 cycles, with core loads keeping the system port waiting, and with the
  host starved
- region state rules
- region 4 at each converted size, with a RAM standing in for the I-cache ways
  and random traffic and fetch in it
- fetch and DTCM starvation with the wait bound and the claim checked each
  cycle
- a cause for each refusal (a refusal in the first cycle after a reset is
  caused by the port opening)
- system resets in mid-traffic with no grant or response during reset

tb_lsu runs mz_lsu with the real mz_tcm and a bundle-level golden model of
loads, stores, AG updates and MFC. Its pipeline driver honours the hold,
commits, traps and squashes bundles, and chooses each bundle a cycle ahead for
the AG copy. It covers:

- a store then a load to the same, an overlapping and an adjacent address in
  consecutive bundles at each size and offset
- AG modes including values outside the software rule
- misaligned, unmapped, privilege and reserved register causes
- a D-cache stand-in whose fills all fail, which makes DRAM loads trap with
  LOAD_BUS, and which takes DRAM stores at random and checks them in commit
  order
- bursts of DRAM stores that fill the 6 DRAM entries and squash bundles while
  TCM stores among them commit
- system traffic on the same banks
- a core reset after a drain with a bundle taken at the first edge after it
- final DTCM and register contents compared after the buffer drains

tb_sys_arb has three random requesters and a slave with random grants and
latencies. Responses are checked per requester and in order, and a requester
is passed over at most twice.

``make -f dv/unit/mem.mk lint-mem`` runs Verilator and slang on each unit.
``synth-mem`` synthesizes mz_tcm, mz_lsu and mz_sys_arb with Yosys, with the
macros as black boxes from the platform liberty files, and fails on any latch.

Timing
~~~~~~

The units are synthesized with the project flow (ORFS Yosys, then OpenSTA at the
WC corner, no placement), with the 30 % port budgets of the project constraints.

===================  ==========  =====================  ========================
Block                Cells       Worst reg2reg slack    Worst slack overall
===================  ==========  =====================  ========================
mz_lsu               38,860      1192 ps                380.8 ps (op_i offset
                                                        through the add to
                                                        dc_load_req_o addr,
                                                        port budgets on both
                                                        ends)
mz_tcm (48 macros)   23,874      1862 ps                446 ps
===================  ==========  =====================  ========================

The mz_lsu row comes from ``make synth UNIT=mz_lsu`` on commit a38e610 and
the mz_tcm row from ``make synth UNIT=mz_tcm`` on commit 8a0af1f. The path
from the EX1 operands through the address add, the grant and the bank select
into the macro inputs crosses the two units and is timed only in the flat
``make synth`` of the top.

The worst mz_lsu path runs from port to port, and both of its ends take 30 % of
the period.

Limits
------

- ``dtcm_sys_claim_i`` is not used by the LSU, because a claimed bank is already
  refused through the grant and the hold is derived from the grant.
- The path from the EX1 address through the TCM grant into the hold flop crosses
  two units and is timed only at the top level.
