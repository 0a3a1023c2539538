Fetch microarchitecture
=======================

mz_fetch brings instruction words into the core a 16-byte block at a time and
cuts them into bundles for decode. It has two fetch stages (F1 and F2), an
8-word queue with a one-block register in front of it, and the aligner (AL),
which reads the head of the queue. A branch target buffer, a return stack and
a fetch-side copy of the two zero-overhead loops steer F1 along the predicted
path.

=================  ==========================================================
Module             Contents
=================  ==========================================================
mz_fetch           F1, the next-address mux and the flush control
mz_fetch_f2        F2, the block register and queue acceptance
mz_fetch_al        the AL stage with the queue, the aligner, the aligner loop
                   copy and the bundle PC
mz_fetch_queue     the queue
mz_fetch_align     the aligner
mz_btb             branch target buffer
mz_return_stack    return stack
mz_loop_predict    the F1 loop copy, and mz_loop_predecode inside it for the
                   F2 predecode of loop set-ups
mz_loop_align      the aligner loop copy
mz_loop_buffer     the loop buffers
mz_fetch_pkg       the types that the stages share
=================  ==========================================================

Stages
------

==========  ==================================================================
Stage       Work
==========  ==================================================================
F1          block address from the F1 register, choice of port (a loop
            buffer, the ITCM or the I-cache), credit check, request, BTB and
            loop lookup, return stack read, next block address
F2          response of the port, marking of each word with its fetch cause,
            check of a predicted branch word, predecode of loop set-up, loop
            buffer fill, write into the queue or into the block register
queue       8 words of 32 bits, a ring filled one block per cycle
AL          length, completion, slot expansion, fetch fault and prediction of
            the bundle at the queue head, combinational from registered state
==========  ==================================================================

A redirect in cycle r is requested in F1 in cycle r+1, and its first bundle
is offered to decode in cycle r+3 when it lies in the first block, or r+4
when it reaches into the second one. Decode registers ``bundle_o`` in the
cycle it asserts ``bundle_ready_i``.

The request address is a flop output, and the ITCM and the I-cache see it
early in the cycle. The port is chosen from the address map (Interface
specification, Address map):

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
are written at the tail and the aligner reads the three words at the head.
Neither side depends on a shift. A block writes the words from its entry
point (the redirect or predicted target address, or word 0) up to the end of
the block, or up to the last word of a predicted taken branch. Its word count
``n`` is known from F2 registers. It enters the queue when the words left
after the drain of this cycle plus the words of the block fit in eight::

   count - drain + n <= 8

``drain`` is the length of the bundle that decode takes in this cycle. This is
the only same-cycle path of the pipeline (queue head, aligner, drain, compare,
write enables), and it is kept to a 4-bit compare after the length logic of
the aligner. A block that arrives in F2 and does not fit is parked in the
block register, and the block register enters the queue ahead of a new
arrival. The queue and the block register together hold twelve words.

F1 does not issue a block that could find no place. It adds the words held in
the queue, in the block register and in F2, and it requests only while that
sum is at most eight. The sum is taken from registers, and the request does
not wait for the aligner. With 3-word bundles taken each cycle, F1 issues in
three cycles out of four and the queue holds three to six words at the start
of each cycle, which is enough for one bundle per cycle.

Counting the real words matters for short loops. A loop of two 3-word
bundles starting at word 3 fetches one, four and one word per pass, and with
four words charged per block F1 stalls at the back edge and the branch costs
two cycles instead of one.

Aligner
-------

The aligner looks at the three words at the queue head and applies the slot
rule of the instruction set (Instruction set, Slot assignment):

- The length is one, two or three words, ending at the first word with E, or
  three when none of the first three has E.
- The bundle is complete when all words up to its E word are in the queue. It
  is not offered before that, and it can straddle 16-byte blocks and 64-byte
  lines.
- Slot 0 takes the first word unless its P bit is set. Slots that no word
  fills hold the NOP word (32'h0). Slots carry the raw words, P and E bits
  included.
- ``illegal`` is set when a word falls into slot 3 or higher, or three words
  have no E. The word that overflows is left out of the slots.

The last word of the bundle may carry a prediction mark (see below). The
aligner then sets ``pred_taken`` and ``pred_target`` from that word, and the
bundle PC register loads the target instead of the fall-through address when
decode takes the bundle.

``bundle_o`` is held stable while it is not taken. Only a redirect or a region
flush changes it.

Fault marking
-------------

F2 replaces each faulting word by 32'h4000_0000 (a NOP with E set, P clear)
and stores its cause beside it in the queue. The bundle therefore ends at its
first faulting word without extra logic in the aligner, and it is offered as
soon as that word is in the queue, without waiting for later words. Only the
last word of a bundle can carry a fault. ``fetch_cause`` is the cause of that
word, and ``fetch_faddr`` is the bundle PC plus four for each earlier word.
Words after a real E word do not fault, because they are not part of the
bundle. The length of a faulting bundle counts the faulting word, and the
slots and ``illegal`` follow the normal rule with the replacement word. All
fields of ``bundle_o`` are thus defined. Decode reports the fetch cause ahead
of ILLEGAL.

F1 checks the block address against the active MPU set in the cycle of the
request, and the result is registered into F2 with the block. All words of a
refused block are marked FETCH_MPU unless they are FETCH_UNMAPPED. The same
flop drives ``icache_mpu_fault_o``. The I-cache starts no fill for a refused
miss, and F2 takes a refused I-cache block at once instead of waiting for
``rsp.valid``. The rule for fetches and the bus is given in MPU
microarchitecture (Fetches and the bus).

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
cancelled, and blocks still enter the queue in address order. A drop costs two
cycles. The I-cache port follows the same rule. A request that sees no
``rsp.valid`` in the next cycle is issued again until it is answered, and the
cache must accept a repeated request for a line it is still filling. A block
that the MPU refused is not issued again, because F2 takes it without an
answer.

``flush_region_i`` names an ITCM region. When any word held in the queue, the
block register or F2 comes from that region, fetch drops everything it holds
and starts again at the next bundle that decode has not taken. Each word of a
block carries its region index for this compare. The bundle PC register keeps
the address of the queue head, and the restart needs no address from outside.
The same flush drops the BTB entries of branches that lie in the region.

Invalidate
~~~~~~~~~~

``inval_i`` names a byte range from ``base`` to ``limit``, both included. The
I-cache range invalidate and OVL_COMMIT drive it. In the cycle in which
``inval_i.valid`` is set, fetch acts as follows:

- Everything held in F2, the block register and the queue is dropped, and
  fetch starts again at the next bundle that decode has not taken, as for a
  region restart. The request F1 makes in that cycle is cancelled. We do not
  compare the range against the queue words, because a restart costs about
  three cycles and invalidates are rare.
- Both loop buffers are cleared.
- The BTB drops the entries whose branch word lies in the range. The compare
  is registered, and the entries go one cycle later. A hit on an old entry in
  between costs at most a wrong prediction.

A redirect in the same cycle wins over the restart. Bundles that decode has
already taken are not refetched here. The I-cache therefore asks the commit
stage for a redirect after each invalidate and ends the invalidate only once
it is made.

Branch target buffer
--------------------

The BTB has 64 entries in 32 sets of two ways. It is indexed by the block that
holds the last word of a branch bundle (address bits 8:4) and tagged with the
rest of that block address. Each entry also holds the word offset of the last
word in the block, which lets a block predict two branches. The entries are
flops, because the lookup must be answered in the cycle that reads it.

==========  =====  =========================================================
Field       Bits   Contents
==========  =====  =========================================================
valid       1      reset, cleared by a region flush
tag         23     block address bits 31:9
offset      2      word of the block that ends the branch bundle
counter     2      saturating, predict taken at 2 and 3
call        1      CALL or CALLR, pushes the fall-through address
ret         1      RET, the target comes from the return stack
target      30     word address of the last taken target
region      3      ITCM region of the branch, for the region flush
==========  =====  =========================================================

F1 looks up the F1 address. An entry hits when its tag matches, its counter
predicts taken and its offset is at or after the word offset of the F1
address, which is where the path enters the block. Its word must also lie
within the words that F1 requests. When both ways hit, the one with the lower
offset wins, because that branch is met first. A loop buffer group that
reaches into the next block is also looked up there by a second read, which
counts only when the first block has no hit. The block after the last set is
read in set 0 and compared with the next tag. A hit that goes out with a
request makes the target the next F1 address, below redirect, restart and
replay in the next-address mux. F2 then writes the block only up to the
branch word and marks that word with the target and the call and return bits.

Training uses ``bp_update_i`` in EX1. The entry is found by the last word of the
bundle. A taken transfer that matches counts up and refreshes the target, and
one that misses takes an empty way, or else the way whose turn it is (one bit
per set), with the counter at 2. A not-taken transfer that matches counts down.
An update in the cycle of a region flush is dropped.

A marked word must end a bundle on all paths into the block. A word with E
(or a faulting word, which F2 replaces by a NOP with E) always does, and
training names only such words. An entry left from code that has since
changed can name a word without E, and F2 therefore checks the E bit of the
marked word. When it is clear, F2 drops the block and the request F1 makes in
that cycle, and F1 fetches the block again without a prediction. This costs
two cycles, like a dropped response, and keeps the word count of each block in
F2 known from registers.

Cost of a taken branch
~~~~~~~~~~~~~~~~~~~~~~

The block with the branch is looked up in F1 in cycle c, the target block is
requested in cycle c+1 and its words can be offered in cycle c+3, one cycle
after the branch bundle at the earliest. A correctly predicted taken transfer
therefore costs nothing when its target bundle lies in the target block. It
costs one cycle when the target bundle crosses into the next block and the
queue holds nothing beyond the branch bundle, because that second block
arrives a cycle later. A mispredicted transfer costs four cycles.

Return stack
------------

The return stack has 8 entries, kept as a ring with a top pointer, and three
copies of its state.

==============  ==========================  =================================
Copy            Moved by                    Used for
==============  ==========================  =================================
speculative     predicted CALL and RET in   return targets in F1
                F1
aligner         marked CALL and RET that    restart after a region flush
pointer         decode takes
resolved        taken CALL and RET in       repair on any redirect
                ``bp_update_i``
==============  ==========================  =================================

A hit on a call entry pushes the fall-through address (the word after the
branch word) and a hit on a return entry pops and uses the top. The pointer
before the update travels with the block into F2. Repair is as follows:

- A redirect copies the whole resolved stack, including the update of that
  cycle, into the speculative copy and the aligner pointer.
- A region restart sets the speculative pointer to the aligner pointer.
- A dropped response or a failed E check sets the speculative pointer to the
  value carried in F2.

Wrong-path pushes only write above the top, so the last two repairs need the
pointer alone.

The F2 checks (a dropped response, a failed E check, a self mark) settle late
in the cycle, so they reach only a few flops of the stack. F1 moves the
speculative pointer whenever it requests, as if its block went on, and the
stack registers whether F2 restored the pointer or held F1. In the next cycle
the pointer is read through that correction, which picks the F2 checkpoint or
the pointer F1 started from. A push is written one cycle late for the same
reason. Until it lands, the top is taken from the pending write, and a push
that F1 did not keep is not written.

We repair from the resolved copy rather than carry a checkpoint with each
bundle, because ``mz_bundle_t`` has no field for one and the resolved copy
also covers all redirect kinds. The resolved copy is exact for a mispredict
in EX1, which includes the update of the mispredicted bundle itself. An update
in the cycle of an EX2 flush is left out. It is not exact after an EX2 flush,
since EX1 may already have resolved the flushed bundle and one behind it, and
a region restart can leave a popped entry overwritten by a later push. Both
cost only mispredicted returns. Calls nested more than eight deep overwrite
the oldest entries.

Zero-overhead loops
-------------------

The architectural loop registers stay at commit. Fetch keeps a copy of each
loop (start, last body word, count and whether the count is known) in
mz_loop_predict and predicts the back edge in F1 like a BTB hit. The word
before LEn is marked, the bundle that ends there leaves the aligner with
``pred_taken`` set and ``pred_target = LSn``, and F1 continues at LSn. EX2
confirms the back edge or repairs it (Core pipeline, Commit).

Loop set-up is predecoded. A word with E and major opcode 29 is taken as a LOOP,
because LOOP sits in slot 2 and therefore ends its bundle. It writes the copy of
loop n with ``LSn`` = the next word, ``LEn = LSn + 4 * len`` and the count from
the immediate. A register count is unknown to fetch. A word that only looks like
a LOOP costs a wrong prediction and nothing else. Words that come from memory
are predecoded in F2, and words that F1 reads from a loop buffer are predecoded
in F1, because they are already in flops. mz_loop_predecode holds the F2
predecode, the stale check and the self mark described below. It has no flops,
and the loop state, the F1 lookup, the F1 predecode and the state update stay in
mz_loop_predict.

F1 looks up the loops with the same rule as the instruction set check:

- A loop whose last body word lies in the block at or after the entry word
  takes its back edge when its count is unknown or above one, and the count is
  decremented.
- Loop 0 is checked first. Where its count is one it is left, and loop 1 may
  take its back edge at the same word.
- A BTB hit on an earlier word wins, and a BTB hit on the same word wins too,
  because a taken transfer in the last bundle leaves the count alone.

The copy must describe the path at F1, and a set-up found after F1 has
looked up the words behind it is handled as follows:

- A set-up predecoded in F1 takes effect at the end of that cycle, so the next
  group is looked up with it.
- A set-up that lands in F2 takes effect at the end of that cycle, and the
  block F1 looks up in the same cycle goes on with the old state. F2 checks
  that block again in the next cycle. F1 fetches it again only where it reads
  the buffer that the set-up starts again.
- Where the first back edge of a new loop lies in the block in F2 (the set-up
  block itself, or the block checked again), F2 marks that word, cuts the
  block after it and sends F1 to LSn. A back edge of the other loop that F1
  had marked further on is undone.
- That back edge lies at most three words after the set-up. F2 checks each
  word for it in parallel, using the low two length bits where the others are
  zero, and picks the set-up word afterwards. This keeps the 13-bit length
  out of the path from the response to the queue.
- The count, valid and known bits of each loop travel with the block into F2,
  and a dropped block or a failed E check restores them.

A count that fetch does not know still counts the back edges it predicts, down
from zero, so that a later register count can be set against them.

Loop state after a redirect
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The copy may have run ahead of a redirected bundle, and each redirect
therefore replaces it. ``redirect_i.loop`` selects the new state:

========================  ====================================================
Redirect                  Loop state afterwards
========================  ====================================================
commit (RedirCommit)      the committed loop registers after the redirecting
                          bundle, for both loops (``regs`` and ``counts`` set)
EX1 mispredict            the counts carried with the branch bundle, start and
(RedirBranch)             end unchanged (``counts`` set)
boot, or no loop state    every count unknown
region restart,           the counts of the aligner copy after the bundle of
invalidate                this cycle
========================  ====================================================

A committed count converts as ``valid = LC != 0`` and ``known = LC < 1024``. A
larger count stays unknown to fetch and costs one repair at exit. An MTC to
LSn, LEn or LCn, a trap, RTE, RETI and any later interrupt entry or MPU switch
are commit redirects, and all of them restore the committed state by this
path.

The counts carried with a bundle come from mz_loop_align, a second copy of the
counts that steps with each bundle decode takes. A bundle whose last word is a
LOOP loads its loop, and a bundle whose last word carries a loop back-edge mark
counts that loop down. Each queue word carries the back-edge bit and loop
number for this. The copy goes out with the bundle as ``bundle_o.loop``, the
counts before that bundle, and travels with it to EX1. This is the right state
after a branch that is taken, because a taken transfer in the last bundle of a
body leaves the count alone. A branch predicted taken that falls through may
still need the loop check, which EX2 then repairs. The aligner copy takes the
same restores as the F1 copy.

Register counts
~~~~~~~~~~~~~~~

A LOOP with a register count reaches fetch as an unknown count. In the cycle
after it commits, commit sends the count on ``loop_count_i``. Each copy whose
count of that loop is still unknown subtracts the back edges it has predicted
since the set-up (the negated unknown count) from LC, and the result becomes
its count when it lies from 1 to 1023. Where fetch has already predicted LC
back edges or more, the count stays unknown and EX2 repairs the exit.

The subtraction works on registers, with and without the edge of the same
cycle, and adds no logic behind the next-state mux of the count. It is taken
only in a cycle in which the count stays or goes one edge down. In other
cycles (an EX1 restore, a cancelled block) the count is held and taken later.
A commit redirect drops it, because its restore already holds it, and so does
a new set-up of the loop. A cancelled block whose checkpoint predates the
subtraction restores the count as unknown, because the checkpoint holds the
edge count of that time with its known bit clear. This happens when the count
was taken in the cycle in which F1 issued the block. A count taken in the
previous cycle is therefore offered again in the cycle of a dropped response,
a failed E check or an undone back edge. It is then set against the restored
edge count, which gives the same result.

Loop buffers
~~~~~~~~~~~~

Each loop has a buffer of 8 words from its start address in mz_loop_buffer,
used for bodies of at most 8 words. The loop copy keeps whether a body fits
and its length beside the start and last word. F1 compares its address with
the start by 16-byte block, and the choice of buffer needs no subtraction
(Implementation, Results). When F1 reaches an address in such a body and all
words it needs are in the buffer, in the fill stage or in the block now in F2,
it issues to the buffer instead of memory. The buffer returns up to four words
from that address, which may cross a 16-byte block. F2 reads the buffer one
cycle later. The BTB is looked up for the block of the F1 address and, through
a second read, for the next block. A taken branch anywhere in the group thus
ends it and is predicted. A hit counts only where its word lies in the group,
and the first one wins. A 3-word body at byte 8 of a block runs at one bundle
per cycle.

Each landing block is held for one cycle in a fill stage and then written into
the buffer of each loop whose short body holds its words. The buffer write
therefore starts from flops. The F2 read takes a word from the fill stage
where the buffer does not hold it yet. Each word has a valid bit, and the
rules are:

- A set-up of loop n clears its buffer at once. The fill stage then writes
  the words of the set-up block that lie in the new body, because the write
  uses the start address of that cycle. An F1 read of that buffer in the
  cycle the set-up lands in F2 is issued again. F1 does not read the buffer
  while a group whose set-up F1 predecoded is in F2, and such a group cannot
  set up the loop whose buffer it comes from. The words held thus belong to
  the start address in the copy.
- A commit redirect (RTE, RETI, MTC, ISYNC, traps, and later interrupts and
  MPU set switches), a region flush of any region, a region restart and an
  invalidate clear both buffers.
- Faulting words are not written. When F2 finds a word missing it drops the
  group, and F1 fetches it from memory.

Cost of a back edge
~~~~~~~~~~~~~~~~~~~

A back edge costs no cycle in the bodies that dv/tests/cases/loop_cost
measures. These are inner bodies of 1 to 6 bundles at each word offset of the
body start, inside an outer loop that sets the inner one up again on each
pass, with separate and with shared ends. The test runs 32 such nests with 736
back edges in 2,602 bundles and 2,602 cycles. With all back edges taken as
redirects from EX2, the same window took 6,626 cycles (5.47 extra per back
edge).

A loop exit costs no cycle either in the loops that loop_cost runs after its
window. Each of them sits inside an outer loop of three passes:

- register counts for both loops (9 inner passes), bodies of 1, 2, 3 and 6
  bundles at each start offset
- a branch in a body of 5 words or 12 words that is taken on the seventh of
  eight passes, so it mispredicts in EX1 on the seventh and eighth passes,
  with immediate and with register counts
- a jump over one bundle in a buffered body, alone in its bundle and with two
  other operations, at each start offset, and again at each start offset in
  the last block of a 512-byte range that puts the jump in the next block,
  which lies in BTB set 0

The run checks 164 exits, all retiring one cycle after the last pass, and 299
jumps after their first, all predicted at no cost (``make test
TEST=loop_cost``). The exits and jumps are found by their labels in the trace.

A wrong prediction costs about five cycles, as a mispredict found in EX2. It
happens at the exit of a loop whose count fetch does not know (Known issues,
Weaknesses of the design), and at a back edge of a loop that fetch holds as
left.

Ports
-----

==================  =====  ===================================================
Port                Dir    Use
==================  =====  ===================================================
redirect_i          in     redirect of any kind, with the loop state to restore
itcm_req_o          out    ITCM request
itcm_rsp_i          in     ITCM response
icache_req_o        out    I-cache request
icache_rsp_i        in     I-cache response
bp_update_i         in     branch outcome from EX1, trains the BTB and the
                           resolved return stack
flush_region_i      in     region flush from OVL_COMMIT and region state
                           changes
flush_region_idx_i  in     region of the flush
inval_i             in     range invalidate (mz_fetch_inval_t)
loop_count_i        in     register count of a committed LOOP
                           (mz_loop_reg_count_t)
bundle_o            out    bundle to decode, with the fetch loop counts before it
bundle_ready_i      in     decode takes ``bundle_o`` in this cycle
mpu_region_i        in     active MPU set (mz_mpu_set_t) for the execute check
user_i              in     privilege of the execute check (STATUS.USER)
icache_mpu_fault_o  out    the I-cache request of the last cycle was refused by
                           the MPU, from the F2 flop
==================  =====  ===================================================

A new fetch input belongs beside ``inval_i``. All flushes and restarts must
enter through ``flush`` in mz_fetch, because that drops F2, the block
register, the queue and the loop copies together.

Assertions
----------

==========================  =====================================================
Property                    Rule
==========================  =====================================================
no_overflow                 the queue count stays at or below eight
no_underflow                the aligner takes no more words than are queued
issue_has_space             F1 requests only while the twelve words have room
arrival_lands               a block arriving in F2 always enters the queue or the
                            block register
push_in_order               each block written continues the predicted path of
                            the last one
queue_matches_stream        while no marked word is queued, the queue holds
                            exactly the words from the bundle PC to the next
                            address to be written
mark_ends_push              a marked word is the last word of its block
marked_words_end_bundles    a marked word that is written has E
prediction_in_block         the marked word lies at or after the entry word
predicted_pc_follows        taking a predicted bundle loads its target as the PC
stack_agrees_when_empty     the speculative and aligner stack pointers agree
                            whenever fetch holds no word
bundle_held                 a bundle that is not taken stays unchanged
idle_until_redirect         no request and no bundle before the first redirect
fault_word_ends_bundle      a faulting word is always the last of its bundle
mark_has_end                a predicted bundle ends at its marked word
hit_on_path, hit_is_first   a BTB hit lies on the path, and the first of two
one_match, ways_differ      no branch is held in both ways of a set
region_cleared              no entry of a flushed region survives the flush
inval_cleared               no entry of an invalidated range survives it
taken_is_trained            every taken update writes an entry that predicts it
counter_steps               a counter moves by at most one per update
speculative_step,           each stack pointer moves by one push or pop, or by a
resolved_step               repair
redirect_copies             a redirect copies the resolved stack
pushed_on_top               a kept push is read back as the top in the next
                            cycle
kept_move_has_no_restore    F1 does not keep its move in a cycle that restores
                            the checkpoint
hit_is_taken,               a loop hit is a taken back edge and lies before any
hit_before_btb              BTB hit
known_count_above_zero      a known count of the aligner copy is not zero
                            while its loop runs
inner_count_above_zero,     a known count of a running loop is not zero
outer_count_above_zero
self_mark_ends_bundle,      a self mark lies on a pushed word with E
self_mark_after_setup
reoffer_not_pending         a register count offered again does not meet
                            one still pending for the same loop
advance_misses_setup        F1 does not advance with a buffer that a landing
                            set-up starts again
body_size_kept              the kept body size of a loop agrees with its start
                            and last word
use_inside_body             a buffer group lies inside the buffer
==========================  =====================================================

Together ``push_in_order`` and ``queue_matches_stream`` show that no word is
lost or duplicated between redirects.

Verification
------------

The testbench (dv/unit/fetch) places an instruction image in a modelled ITCM
and DRAM and compares each bundle that decode takes (PC, length, slots,
``illegal``, fetch cause and address) with a table from the reference model.
The model is a Python program written from Instruction set. It cuts the
bundle at each word address by the slot counter rule. Each run also checks
that a bundle starts where the previous one led (its fall-through address, or
its target when ``pred_taken`` is set).

The random runs generate streams of legal bundles, illegal ones (slot
overflow, three words without E) and random words. They use windows that
cross the boundaries between ITCM regions, from region 4 into unmapped space,
into DTCM and DRAM with random bus errors, with regions that are not LIVE
chosen per seed. They drive random redirects to any word, random drops of
``rsp.valid`` on both ports, random ``bundle_ready_i``, random region flushes,
invalidates of a range around the stream and one reset in mid-traffic followed
by a redirect in the first cycle after it. Because nothing trains the BTB
here, bundles must come without a prediction, except at a loop back edge. Each
LOOP word served is recorded, and a predicted bundle must have one at
``pred_target - 4`` whose body ends at the fall-through of the bundle. A
watchdog stops a run when no bundle is taken for 200 cycles.

The throughput runs hold ``bundle_ready_i`` high with all regions LIVE and
count the cycles from the first bundle after each redirect to the last one
before the next. Their streams hold no LOOP word and stay straight.

The program runs use code with real control transfers in slot 2: counted
loops, zero-overhead loops (LOOP0 alone or set up again inside LOOP1, with
separate or shared ends), forward branches, direct and indirect calls,
returns, jump tables and jumps, with main and eight functions in ITCM and four
in DRAM. Calls chain up to twelve deep. Half of the LOOPs take an immediate
count from 0 to 8. The others take a register count, chosen at each set-up
from 0 to 8 or from 40 to 64 (an outer loop from 1 to 3 or 40 to 44), and 40
percent of inner bodies hold a forward branch. The model executes the program
without any predictor and writes the bundle stream of the true path, with the
outcome of each transfer and loop back edge and the loop registers after each
bundle.

The testbench plays DE, EX1, EX2 and commit as the core does:

- EX1 resolves each true-path bundle two cycles after decode takes it and
  sends ``bp_update_i`` (a back edge is not a taken transfer there). Where a
  transfer was mispredicted it redirects with the counts the bundle carries
  (``RedirBranch``). A bundle predicted taken without a taken transfer is
  left to EX2.
- EX2 compares the next PC left after EX1 with the true one. Where they
  differ it sends a commit redirect with the loop registers after the
  bundle.
- The injected EX2 flushes replay the oldest bundle in flight with the loop
  registers before it.
- A LOOP with a register count sends the count on ``loop_count_i`` in the
  cycle after it leaves EX2, unless a commit redirect is sent in that cycle.

Each run must predict at least one back edge and send at least one register
count. Bundles taken after a mispredicted one are checked against the table
only, and are squashed by the redirect. On top of drops, random
``bundle_ready_i``, region flushes and a reset, the program runs inject EX2
flushes and training updates for random words of the image, as an entry left
from changed code would be. A quiet variant leaves out flushes, the reset and
the injected training. It then requires each return whose stack entry cannot
have been overwritten by deeper calls to be predicted to the right address.

Runs without injected training (the quiet runs and the loop-state runs,
``+stale_rate=0``) also check the loop copy. A true-path bundle whose
fall-through address is the end of a running loop must have its back edge or
exit predicted, provided all running loops are exact. A loop becomes exact
with a set-up that has an immediate count, a register count of 0 or a
register count of at least 40, which arrives before fetch can have predicted
that many back edges. A commit redirect makes all loops whose count is below
1024 exact. A loop stops being exact on a reset or a boot redirect, and on an
EX1 restore in two cases:

- decode took the branch bundle no later than the cycle in which the register
  count of the loop arrived, which leaves the counts that the bundle carries
  unknown
- a LOOP of the same loop at another address was read from memory since the
  last redirect, which may have put its start and end in the fetch copy

Both cases are listed in Known issues (Weaknesses of the design). The runs
report how many loop ends were checked and how many were left out. Two quiet
runs (``+drop_after_count``) also drop each response in the cycle after a
register count arrives, which is where a dropped block restores a checkpoint
from before the count. We checked that the loop check fails when
``loop_count_i`` is tied to zero, and when the commit redirects or the EX1
restores carry no loop state.

The loop runs measure the cost of correctly predicted taken transfers with
``bundle_ready_i`` always high, as the cycles between the branch bundle and
its target bundle at the fetch output minus one. They run 96 loops of one to
six bundles at every start offset in four mixes (all 3-word bundles, 1-word
bundles with a 2-word branch, two random mixes), 24 passes each, and then 40
loops that call a short function. Each cost must be at most one cycle, and
one only when the target bundle crosses into the next block.

``make -C dv/unit/fetch test`` runs eight random seeds, three throughput
seeds, eight program seeds, two quiet program seeds, eight loop-state program
seeds, two quiet seeds with drops after register counts and three loop seeds.

=====================================  =========================================
Run                                    Result
=====================================  =========================================
random, seeds 1 to 8, 40,000 bundles   every bundle matches the model, 0 to
each                                   135 loop back edges predicted per seed,
                                       each explained by a LOOP word, 283 to
                                       336 invalidates per seed
throughput, seeds 1 to 3, 100,000      exactly 1.000 bundles per cycle after
bundles each (mixed 1- to 3-word       start-up
bundles, then 3-word bundles only)
redirect to first bundle               3 or 4 cycles
program, seeds 1 to 8, 40,000          every true-path bundle matches the model,
true-path bundles each                 71 to 88 percent of taken transfers and
                                       90 to 99.7 percent of back edges and
                                       skips predicted, 27 to 304 hits dropped
                                       by the E check and 30 to 1,986
                                       register counts sent per seed
program quiet, seeds 1 and 2           no return predicted to a wrong address
                                       except after more than eight nested
                                       calls, no loop end mispredicted (1,610
                                       and 5,593 checked)
program loop state, seeds 1 to 8       no loop end mispredicted, 327 to 5,899
                                       checked and 146 to 5,027 left out per
                                       seed
program quiet with drops after         no loop end mispredicted, 39 and 679
register counts, seeds 7 and 8         responses dropped after a count (seed 8
                                       fails without the repeated offer)
loops, seeds 1 to 3                    no predicted transfer above the bound
``make synth UNIT=mz_fetch``           413.6 ps worst setup slack at the WC
                                       corner (``itcm_rsp_i`` to the loop
                                       count), no failing endpoint, 83,638
                                       cells, 6,686 flops. The F2 MPU flop
                                       has 1,210.5 ps to its worst endpoint
                                       and 1,771.2 ps to
                                       ``icache_mpu_fault_o``
=====================================  =========================================

The cost of a predicted back edge for loop seed 1 is given below as the
number of passes that cost 0 and 1 cycles (88 passes per cell, none cost
more). Calls, returns and jumps in the same run cost 0 cycles 2,491 times and
1 cycle 229 times.

=============  ==========  ==========  ==========  ==========
Loop bundles   offset 0    offset 1    offset 2    offset 3
=============  ==========  ==========  ==========  ==========
1              88 / 0      88 / 0      44 / 44     0 / 88
2              88 / 0      88 / 0      77 / 11     66 / 22
3 to 6         88 / 0      88 / 0      66 / 22     66 / 22
=============  ==========  ==========  ==========  ==========

Each 1-cycle case is a target bundle that crosses into the next block. The
loop runs measure loops in a steady state only. The first passes, which
mispredict while the BTB learns, are not part of the table.
