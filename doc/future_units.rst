Rules beyond the architecture
=============================

The caches, zero-overhead loop buffers, interrupt controller, MPU, DMA and debug
unit follow the architecture. The rules below settle the cases that the
architecture leaves open, and the units are built to them. The tests of the
cases behind most of these rules are named in Design review (R-1, R-2 and R-4
to R-6).

Fetch side
----------

- Each loop buffer has a valid bit. It is cleared by a LOOP set-up or an MTC to
  the registers of that loop, by RTE and RETI, by any I-cache invalidate, by a
  change of any region state and by an MPU set switch. While it is clear, fetch
  refills the buffer from the start address of the loop before the next back
  edge, and the back edge is taken through the normal fetch path.
- OVL_COMMIT drops queue, BTB and loop buffer entries that came from the region.
- A range invalidate that covers a line with a fill in flight poisons the fill,
  so its data is neither installed nor forwarded and the fetch misses again.

D-cache
-------

- Before a maintenance walk starts, including the clean of the core-reset
  sequence, it waits until each MSHR whose line lies in the range has
  installed its line or failed. New misses in the range wait until the walk
  ends.
- A fill that returns an AXI error and holds store data raises the imprecise
  bus-error interrupt (source 26) with the line address and frees the MSHR. The
  store is reported, not retried, and is no longer owed to DRAM, so a later
  clean of the line completes without it.
- A failed fill for a load records the error for the replayed load, which traps
  with LOAD_BUS. Where the bundle is abandoned instead (an interrupt or trap
  flushes it), the MSHR is freed at the flush, so no MSHR waits for a replay
  that does not come.

Way conversion and core reset
-----------------------------

- The way map and the access path of region 4 are in the system reset domain.
  The core reset clears only the tags and control of the ways that are still
  cache, so a LIVE region 4 keeps its code across a core reset.
- The core-reset sequence also waits for system-port accesses to region 4 that
  have been accepted, and the system port keeps serving region 4 during the
  reset.

Debug reset
-----------

- The assertion of dbg_presetn_i is synchronized as well as its release.
  Before the internal debug reset asserts, PREADY is held low, new debug
  requests are blocked, an accepted system-port access is finished and the
  outputs of the unit to the system port are isolated. The internal reset then
  asserts from a clk flop, so no partly reset request reaches mz_tcm.
