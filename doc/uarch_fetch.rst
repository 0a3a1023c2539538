Fetch microarchitecture
=======================

mz_fetch brings instruction words into the core a 16-byte block at a time and
cuts them into bundles for decode. It has two fetch stages (F1 and F2), an
8-word queue with a one-block register in front of it, and the aligner (AL),
which reads the head of the queue. The unit is split into three modules:
mz_fetch (F1, F2, the block register and the control), mz_fetch_queue and
mz_fetch_align.

Stages
------

==========  ==================================================================
Stage       Work
==========  ==================================================================
F1          block address from the F1 register, choice of port, credit check,
            request to the ITCM or the I-cache port
F2          response of the port, marking of each word with its fetch cause,
            write into the queue or into the block register
queue       8 words of 32 bits, a ring filled one block per cycle
AL          length, completion, slot expansion and fetch fault of the bundle
            at the queue head, combinational from registered state
==========  ==================================================================

A redirect in cycle r is requested in F1 in cycle r+1, and its first bundle
is offered to decode in cycle r+3 when it lies in the first block, or r+4
when it reaches into the second one. Decode registers ``bundle_o`` in the
cycle it asserts ``bundle_ready_i``.

The request address is a flop output, so the ITCM and the I-cache see it
early in the cycle. The port is chosen from the address map of the interface
specification:

=========================  =========  =====================================
Address                    Port       Words marked
=========================  =========  =====================================
ITCM regions 0 to 4        ITCM       FETCH_REGION when ``rsp.live`` is low
DRAM (0x8000_0000 and up)  I-cache    FETCH_BUS where ``rsp.bus_err`` is set
anything else              none       FETCH_UNMAPPED, nothing is requested
=========================  =========  =====================================

A block of an unmapped address still passes through F2 so that its words reach
the aligner in order, marked as faults.

Queue and block register
------------------------

We keep the queue as a ring with head and tail pointers and a count. Blocks
are written at the tail and the aligner reads the three words at the head, so
neither side depends on a shift. A block enters the queue when the words left
after this cycle's drain plus four fit in eight::

   count - drain + 4 <= 8

``drain`` is the length of the bundle that decode takes in this cycle. This is
the one same-cycle path of the pipeline (queue head, aligner, drain, compare,
write enables), and it is kept to a 4-bit compare after the aligner's length
logic. A block that arrives in F2 and does not fit is parked in the block
register, and the block register always enters the queue ahead of a new
arrival. The queue and the block register together hold twelve words.

F1 never issues a block that could find no place. It counts the words held in
the queue and four for each block in the block register or in flight in F2,
and it requests only while that sum is at most eight. The sum is taken from
registers, so the request does not wait for the aligner. With 3-word bundles
taken every cycle, F1 issues in three cycles out of four and the queue holds
three to six words at the start of each cycle, which is enough for one bundle
per cycle.

The first block after a redirect writes only the words from the redirect
address on. The acceptance rule still counts it as four words, which costs
nothing measurable.

Aligner
-------

The aligner looks at the three words at the queue head and applies the slot
rule of the instruction set (Instruction set, Slot assignment):

- The length is one, two or three words, ending at the first word with E, or
  three when none of the first three has E.
- The bundle is complete when every word up to its E word is in the queue. It
  is not offered before that, and it can straddle 16-byte blocks and 64-byte
  lines.
- Slot 0 takes the first word unless its P bit is set. Slots that no word
  fills hold the NOP word (32'h0). Slots carry the raw words, P and E bits
  included.
- ``illegal`` is set when a word falls into slot 3 or higher, or three words
  have no E. The word that overflows is left out of the slots.

``bundle_o`` is held stable while it is not taken. Only a redirect or a region
flush changes it.

Fault marking
-------------

F2 replaces every faulting word by 32'h4000_0000 (a NOP with E set, P clear)
and stores its cause beside it in the queue. The bundle therefore ends at its
first faulting word without extra logic in the aligner, and it is offered as
soon as that word is in the queue, without waiting for later words. Only the
last word of a bundle can carry a fault, so ``fetch_cause`` is that word's
cause and ``fetch_faddr`` is the bundle PC plus four for each earlier word.
Words after a real E word never fault, because they are not part of the
bundle. The length of a faulting bundle counts the faulting word, and the
slots and ``illegal`` follow the normal rule with the replacement word, so
every field of ``bundle_o`` is defined. Decode reports the fetch cause ahead
of ILLEGAL.

The fetch port has no MPU input yet, so FETCH_MPU is never produced here.

Redirect, replay and region flush
---------------------------------

A valid ``redirect_i`` of any kind empties F2, the block register and the queue
at the end of its cycle, and F1 requests the block holding ``redirect_i.pc`` in
the next cycle. The redirect address may be any word of a block, and the words
before it are not written into the queue. After reset fetch is idle until the
first redirect.

The TCM may withhold ``rsp.valid`` for one cycle when a starved host read takes
the region. The block was then never read, so F2 drops it and F1 requests it
again in the next cycle. The request F1 made in the cycle of the drop is
cancelled, so blocks still enter the queue in address order. A drop costs two
cycles. The I-cache port follows the same rule: a request that sees no
``rsp.valid`` in the next cycle is issued again until it is answered, so the
cache must accept a repeated request for a line it is still filling.

``flush_region_i`` names an ITCM region. When any word held in the queue, the
block register or F2 comes from that region, fetch drops everything it holds
and starts again at the next bundle that decode has not taken. Every word of a
block carries its region index for this compare. The bundle PC register keeps
the address of the queue head, so the restart needs no address from outside.

Prediction
----------

Fetch follows the sequential path only for now. ``bp_update_i`` is kept at the
ports and ``pred_taken`` is always low. The predictors slot in as follows.

- The branch target buffer (64 entries, 2-bit counters) is read in F1 with the
  F1 block address. A hit on a block that holds the last word of a taken
  branch bundle makes the target the next F1 address, below redirect, restart
  and replay in the next-address mux. F2 then writes the block only up to that
  word and marks it, and the aligner sets ``pred_taken`` and ``pred_target`` on
  the bundle that ends with the marked word and loads the target into the
  bundle PC register instead of the fall-through address.
- The return stack (8 entries) supplies the target for a block whose entry is
  marked as a return. It is updated speculatively in F1 and copied back from a
  resolved copy trained by ``bp_update_i`` on a redirect.
- Each loop buffer holds the first 8 words from its start address and feeds
  the aligner in place of the queue at the back edge, while F1 continues at
  the start address plus 32 bytes.

The queue then no longer holds consecutive addresses, so the bundle PC will be
taken from the marked word's target and the continuity assertion below will
follow the predicted path.

Assertions
----------

==========================  =====================================================
Property                    Rule
==========================  =====================================================
no_overflow                 the queue count never passes eight
no_underflow                the aligner never takes more words than are queued
issue_has_space             F1 requests only while the twelve words have room
arrival_lands               a block arriving in F2 always enters the queue or the
                            block register
push_in_order               each block written continues the address of the last
queue_matches_stream        the queue holds exactly the words from the bundle PC
                            to the next address to be written
bundle_held                 a bundle that is not taken stays unchanged
idle_until_redirect         no request and no bundle before the first redirect
fault_word_ends_bundle      a faulting word is always the last of its bundle
==========================  =====================================================

Together ``push_in_order`` and ``queue_matches_stream`` show that no word is
lost or duplicated between redirects.

Verification
------------

The testbench (dv/unit/fetch) places an instruction image in a modelled ITCM
and DRAM and compares every bundle that decode takes (PC, length, slots,
``illegal``, fetch cause and address) with a table from the reference model.
The model is a Python program written from the instruction set specification.
It generates random streams of legal bundles, illegal ones (slot overflow,
three words without E) and random words, and it cuts the bundle at every word
address by the slot counter rule. The random runs use windows that cross the
boundaries between ITCM regions, from region 4 into unmapped space, into DTCM
and DRAM with random bus errors, with regions that are not LIVE chosen per
seed. They drive random redirects to any word, random drops of ``rsp.valid``
on both ports, random ``bundle_ready_i``, random region flushes and one reset
in mid-traffic followed by a redirect in the first cycle after it. A watchdog
stops the run when no bundle is taken for 200 cycles.

The throughput runs hold ``bundle_ready_i`` high with all regions LIVE and
count the cycles from the first bundle after each redirect to the last one
before the next. ``make -C dv/unit/fetch test`` runs eight random seeds and
three throughput seeds.

=====================================  =========================================
Run                                    Result
=====================================  =========================================
random, seeds 1 to 8, 40,000 bundles   every bundle matches the model
each
throughput, seeds 1 to 3, 100,000      exactly 1.000 bundles per cycle after
bundles each (mixed 1- to 3-word       start-up
bundles, then 3-word bundles only)
redirect to first bundle               3 or 4 cycles
yosys, mz_fetch alone                  3,845 generic cells, no latch, no
                                       undriven net
=====================================  =========================================
