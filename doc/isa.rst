Instruction set
===============

The manzanita core issues bundles of up to three operations per cycle. A bundle is
one to three 32-bit words in instruction memory, and two bits of each word say how
the words fill the three issue slots. Data is little-endian two's complement
throughout.

The split between data and immediate register files, the dual multiply-add, the
bi-directional shift and the two-bit bundle compression follow the paper
"Ultra-low-power DSP for Audio Signal Processing". The address generators follow
the address remapper of "A Compact DSP Core with Static Floating-Point Unit"
(section 3).

Architectural state
-------------------

============  ==========================================================
State         Contents
============  ==========================================================
PC            address of the next bundle, bits 1:0 always zero
r0 to r31     data registers, 32 bits, none hardwired
i0 to i3      immediate registers, 32 bits, bits 11:0 always zero
AG0 to AG7    address generators, each BASE, LEN, STRIDE and INDEX
CR            control registers, listed under `Control registers`_
memory        the address map of Interface specification (Address map)
============  ==========================================================

An aligned pair (r0:r1, r2:r3 and so on) is one 64-bit operand. The even register
holds bits 31:0 and the odd register bits 63:32. A pair is named by its even
register in assembly (``r4`` as a pair means r4:r5) and in encodings (see
`Illegal bundles`_ for an odd number in a pair field).

Registers and control registers reset to zero, except ILEVEL, which resets to 8.
PC resets to the host register BOOT_PC.

Bundles
-------

Word format
~~~~~~~~~~~

======  ======  ==========================================================
Bits    Name    Meaning
======  ======  ==========================================================
31      P       one NOP slot is omitted before this word
30      E       this word ends the bundle
29:25   MAJOR   major opcode
24:0            operation fields, by format
======  ======  ==========================================================

Slot assignment
~~~~~~~~~~~~~~~

The words of a bundle are taken in address order. A slot counter starts at 0.
For each word, P adds one to the counter, the word goes into the slot the counter
names, and the counter then advances by one. The word with E set is the last word
of the bundle, and slots the bundle does not fill hold NOPs.

A bundle is illegal when a word would go into a slot numbered 3 or higher, which
covers a word with P set in slot position 2 and three words without E. The length
of a bundle is the number of its words, one to three, and its fall-through
address is ``PC + 4 * length``. A bundle can start at any 4-byte address and may
cross a 16-byte fetch block and a 64-byte line.

Examples, with ``.`` for an omitted NOP:

==============================  ===========  ========
Words (P, E)                    Slots        Length
==============================  ===========  ========
(0,1)                           A . .        1
(1,1)                           . A .        1
(0,0) (1,1)                     A . B        2
(1,0) (0,1)                     . A B        2
(0,0) (0,0) (0,1)               A B C        3
(1,0) (1,1)                     illegal      2
(0,0) (0,0) (0,0)               illegal      3
==============================  ===========  ========

Slot units
~~~~~~~~~~

=============================================  ======  ======  ======
Operation class                                Slot 0  Slot 1  Slot 2
=============================================  ======  ======  ======
NOP, ALU, immediate ALU, MOVI, LIH             yes     yes     yes
MUL, DMAC, DMUL, XSH (complex shifter)         yes     yes     no
loads and stores (base and AG forms)           no      yes     yes
BR, J, CALL, LOOP, SYS                         no      no      yes
=============================================  ======  ======  ======

A bundle therefore holds at most two memory operations and one control
transfer.

Illegal bundles
~~~~~~~~~~~~~~~

A bundle is illegal, and traps with cause ILLEGAL before any of it takes effect,
when any of these holds:

- the words do not fit the slots (`Slot assignment`_)
- an operation sits in a slot that lacks its unit
- a reserved major opcode, function code or control register number is used, or a
  field the encoding marks as zero is not zero
- a pair field holds an odd register number
- two operations write the same data register, where a pair counts as both of its
  registers (a CALL or CALLR counts as a write of r31)
- two operations write the same immediate register
- two memory operations name the same address generator, or an MTC writes a
  register of an address generator that a memory operation of the bundle names
- two operations write the same control register, where LOOPn and an MTC to LSn,
  LEn or LCn count as writes of the same loop
- an XSH field extract or insert has ``pos + len > 32``, or a LOOP has a zero body
  length

Execution order inside a bundle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each operation reads the state before the bundle, and all writes of the bundle
happen together after it. A load in slot 2 does not see a store in slot 1 of the
same bundle. Where two stores of one bundle write the same byte, the store in slot
2 provides it.

Either the whole bundle commits or none of it does. A bundle that traps writes no
register, immediate register, control register, address generator or memory, and
takes no loop back edge.

Formats
-------

=======  =======  =======  =======  =======  ==================================
Format   24:20    19:15    14:10    9:5      4:0
=======  =======  =======  =======  =======  ==================================
R        rd       ra       rb       fn[9:5]  fn[4:0]
R4       rd       ra       rb       rc       fn5
I        rd       ra                         fz in 14:12, imm12 in 11:0
=======  =======  =======  =======  =======  ==================================

The other formats are given with their operations.

Immediate and fusion
~~~~~~~~~~~~~~~~~~~~

Each format with a 12-bit immediate has the 3-bit field fz, which selects the
value K:

=====  ==============================================
fz     K
=====  ==============================================
0      imm12 sign-extended
1      imm12 zero-extended
2, 3   reserved (illegal bundle)
4+k    ``{ik[31:12], imm12}`` for immediate register ik
=====  ==============================================

With ``LIH ik, hi20`` and one fused consumer, any 32-bit constant costs two
operations, and one LIH serves all later consumers that share the upper 20
bits. A fused consumer reads ik as it was before its bundle.

Major opcodes
~~~~~~~~~~~~~

=====  =======  ======  ===============================================
Major  Name     Format  Operations
=====  =======  ======  ===============================================
0      NOP      --      bits 24:0 zero
1      ALU      R       register and short-immediate ALU operations
2      ADDI     I       ``rd = ra + K``
3      ANDI     I       ``rd = ra & K``
4      ORI      I       ``rd = ra | K``
5      XORI     I       ``rd = ra ^ K``
6      SLTI     I       ``rd = (signed ra < signed K) ? 1 : 0``
7      SLTIU    I       ``rd = (ra < K) ? 1 : 0``, unsigned
8      MOVI     I       ``rd = K``, ra field zero
9      MUL      R       32x32 multiplies
10     DMAC     R       dual 32x16 multiply-accumulate
11     DMUL     R4      dual 32x16 multiply, no accumulator
12     XSH      R       complex shifts
13-18  loads    I       LB, LBU, LH, LHU, LW, LD, base plus K
19-22  stores   I       SB, SH, SW, SD, base plus K
23     AGM      AGM     loads and stores through an address generator
24     LIH      U       ``ik = imm20 << 12``
25     BR       B       conditional branch
26     J        J       jump
27     CALL     J       call
28     SYS      S       indirect jumps, returns, traps, moves
29     LOOP     L       zero-overhead loop set-up
30-31           --      reserved
=====  =======  ======  ===============================================

ALU operations
--------------

Major 1 uses the R format. Bits 9:6 of fn are zero except for SHBI. The
shift amount ``rb[4:0]`` means the low five bits of register rb.

====  ======  ======================================================
fn    Name    Result
====  ======  ======================================================
0     ADD     ``ra + rb``
1     SUB     ``ra - rb``
2     AND     ``ra & rb``
3     OR      ``ra | rb``
4     XOR     ``ra ^ rb``
5     ANDN    ``ra & ~rb``
6     SLL     ``ra << rb[4:0]``
7     SRL     ``ra >> rb[4:0]``, logical
8     SRA     ``ra >>> rb[4:0]``, arithmetic
9     MIN     signed minimum
10    MAX     signed maximum
11    MINU    unsigned minimum
12    MAXU    unsigned maximum
13    ADDS    ``sat32(ra + rb)``, signed
14    SUBS    ``sat32(ra - rb)``, signed
15    SEQ     ``ra == rb``
16    SNE     ``ra != rb``
17    SLT     signed ``ra < rb``
18    SLTU    unsigned ``ra < rb``
19    SGE     signed ``ra >= rb``
20    SGEU    unsigned ``ra >= rb``
21    SHB     bi-directional shift of ra by the signed amount ``rb[5:0]``
22    ABS     ``sat32(|ra|)``, rb field zero
32    SLLI    ``ra << u5``, with u5 the rb field
33    SRLI    ``ra >> u5``
34    SRAI    ``ra >>> u5``
35    SHBI    bi-directional shift of ra by the signed amount ``{fn[6], rb}``
36    SAT     ``ra`` saturated to ``u5 + 1`` signed bits
====  ======  ======================================================

For SHBI the function field is 35 or 99 (fn[6] set), so the amount covers -32 to
31. Compares write 1 or 0. ``sat32(x)`` clamps the exact result to
-2\ :sup:`31` to 2\ :sup:`31`-1. SAT clamps to -2\ :sup:`u5` to 2\ :sup:`u5`-1,
so u5 = 15 gives a 16-bit range and u5 = 31 passes ra through.

Bi-directional shift
~~~~~~~~~~~~~~~~~~~~

For a signed amount s in -32 to 31:

- With s >= 0, ra is shifted left by s and saturated. The result is
  ``sat32(ra * 2^s)`` of the exact product.
- With s < 0, ra is shifted right arithmetically by n = -s and rounded to
  nearest, ties up. The result is ``(ra + 2^(n-1)) >>> n`` computed in 33 bits,
  which cannot overflow. For n = 32 this gives 0 for any ra.

Multiplies
----------

Major 9 uses the R format with bits 9:3 of fn zero. The MULW forms write the
pair rd, which is named by its even register.

====  ======  ======================================================
fn    Name    Result
====  ======  ======================================================
0     MUL     bits 31:0 of ``ra * rb``
1     MULH    bits 63:32 of the signed product
2     MULHU   bits 63:32 of the unsigned product
3     MULQ    ``sat32((ra * rb + 2^30) >>> 31)``, signed Q31 product
4     MULW    pair rd = signed 64-bit product
5     MULWU   pair rd = unsigned 64-bit product
====  ======  ======================================================

MULQ saturates only for ``0x8000_0000 * 0x8000_0000``, which gives
0x7FFF_FFFF.

Dual multiply-accumulate
~~~~~~~~~~~~~~~~~~~~~~~~

Major 10 uses the R format. rd is the accumulator, ra names the pair rp (even),
rb is rt, fn[5:0] is the shift sh and fn[9:6] the form.

::

   sum = sext(rp.even * sext(rt[15:0])) + sext(rp.odd * sext(rt[31:16]))
   acc = sum >>> sh

Each product is an exact 48-bit signed value. The sum is kept to 49 bits, which
two full-scale products cannot overflow. sh is 0 to 63, and the shift is
arithmetic on the 49-bit sum, so a shift of 48 or more gives 0 or -1.

=======  =======  ==========================================================
fn[9:6]  Name     Result
=======  =======  ==========================================================
0        DMAC     ``rd = (rd + acc)[31:0]``, wrapping
1        DMACS    ``rd = sat32(sext(rd) + acc)``, computed exactly
other             reserved
=======  =======  ==========================================================

DMUL (major 11, R4 format) is the non-accumulating form on two separate
registers. rd, ra, rb and rc are registers and fn5 is the shift:

::

   sum = sext(ra * sext(rc[15:0])) + sext(rb * sext(rc[31:16]))
   rd  = sat32(sum >>> fn5)

Complex shifts
--------------

Major 12 uses the R format with the operation in fn[9:7]. The funnel shifts read
the pair named by ra as the 64-bit value ``{ra+1, ra}``. For field operations pos
is the rb field and len is ``fn[4:0] + 1``.

=======  =====  ==============================================================
fn[9:7]  Name   Result
=======  =====  ==============================================================
0        FSR    bits 31:0 of ``{ra+1, ra} >> rb[4:0]``, fn[6:0] zero
1        FSL    bits 63:32 of ``{ra+1, ra} << rb[4:0]``, fn[6:0] zero
2        FSRI   bits 31:0 of ``{ra+1, ra} >> fn[4:0]``, rb and fn[6:5] zero
3        FSLI   bits 63:32 of ``{ra+1, ra} << fn[4:0]``, rb and fn[6:5] zero
4        CLS    number of consecutive bits of ra from bit 30 down that equal
                bit 31, 0 to 31, rb and fn[6:0] zero
5        EXTS   ``ra[pos+len-1:pos]`` sign-extended, fn[6:5] zero
6        EXTU   ``ra[pos+len-1:pos]`` zero-extended, fn[6:5] zero
7        INS    rd with bits ``pos+len-1:pos`` replaced by ``ra[len-1:0]``,
                fn[6:5] zero
=======  =====  ==============================================================

INS reads rd as its third operand.

Loads and stores
----------------

Base plus immediate
~~~~~~~~~~~~~~~~~~~

Majors 13 to 22 use the I format. The address is ``ra + K``. For a store the rd
field names the source register or pair.

=====  ====  ====  =================================================
Major  Name  Size  Effect
=====  ====  ====  =================================================
13     LB    1     ``rd = sext(mem8)``
14     LBU   1     ``rd = zext(mem8)``
15     LH    2     ``rd = sext(mem16)``
16     LHU   2     ``rd = zext(mem16)``
17     LW    4     ``rd = mem32``
18     LD    8     pair rd = mem64, even register from the lower address
19     SB    1     ``mem8 = rd[7:0]``
20     SH    2     ``mem16 = rd[15:0]``
21     SW    4     ``mem32 = rd``
22     SD    8     ``mem64 = pair rd``
=====  ====  ====  =================================================

Address generators
~~~~~~~~~~~~~~~~~~

Major 23 (AGM) accesses memory through address generator g:

======  ========  ===========================================================
Bits    Field     Meaning
======  ========  ===========================================================
24:20   rd        destination, or source for a store
19:17   g         address generator
16:13   mop       0 LB, 1 LBU, 2 LH, 3 LHU, 4 LW, 5 LD, 8 SB, 9 SH, 10 SW,
                  11 SD, other values reserved
12:0              zero
======  ========  ===========================================================

The access uses the address ``BASE + INDEX`` and then updates INDEX. Below, s
is STRIDE and L is LEN, and the first mode that applies is used.

- In bit-reverse mode (bit g of AGBREV set),
  ``INDEX = rev(rev(INDEX & m) + rev(s & m)) & m`` with ``m = ~(size - 1)``,
  where rev reverses the 32 bits. This is an addition whose carries run from
  high bits to low bits and drop below the access size. With INDEX starting at
  0 and s equal to half a buffer of 2\ :sup:`k` bytes, it visits the elements
  in bit-reversed order.
- In linear mode (L = 0), ``INDEX = INDEX + s``, modulo 2\ :sup:`32`.
- In modulo mode (L != 0), ``t = INDEX + s``. Where s >= 0 (signed) and t >= L
  (unsigned), INDEX becomes ``t - L``. Where s < 0 and t < 0 (signed), INDEX
  becomes ``t + L``. Otherwise INDEX becomes t. The result lies in 0 to L-1
  when INDEX did and ``|s| <= L``. Software keeps to that rule, and outside it
  the formula still defines the result.

The update is part of the bundle and commits with it. A trapped access
therefore leaves INDEX unchanged.

Alignment and targets
~~~~~~~~~~~~~~~~~~~~~

An access of size n must have an address that is a multiple of n, or it traps
with LOAD_MISALIGNED or STORE_MISALIGNED. Data accesses reach the DTCM, the
core-local registers and DRAM. Core-local registers need supervisor mode and
32-bit accesses. Any other target traps. The address map is given in Interface
specification (Address map).

====================================  ==============================
Access                                Cause
====================================  ==============================
misaligned                            LOAD/STORE_MISALIGNED
ITCM, unmapped, core-local register   LOAD/STORE_UNMAPPED
at a reserved offset or not 32-bit
core-local register in user mode      PRIVILEGE
refused by the MPU                    LOAD/STORE_MPU
D-cache fill returned an AXI error    LOAD_BUS
====================================  ==============================

Misalignment is checked first, then the target, then privilege, then the MPU.
The MPU checks fetches and data accesses to all targets with the privilege
of the bundle (STATUS.USER), and where no region contains the address it
allows supervisor accesses and refuses user ones. Its regions are described
in MPU microarchitecture (Regions). For core-local registers the size is part
of the target check, and a reserved offset is checked after privilege. User
code therefore cannot probe which offsets exist.

Immediate registers
-------------------

LIH (major 24) has bits 24:22 zero, the register k in bits 21:20 and imm20 in
bits 19:0. It sets ``ik = imm20 << 12`` and runs in any slot.

Control transfer
----------------

All control transfers sit in slot 2 and take effect when their bundle commits.
PC-relative targets are relative to the address of the first word of the
bundle. There are no delay slots.

==========  =============================================================
Operation   Encoding and effect
==========  =============================================================
BR          major 25, bits 24:22 cond, 21:17 ra, 16:12 rb, 11:0 off12.
            Where the condition holds, ``PC = PC + 4 * sext(off12)``.
            The conditions are 0 EQ, 1 NE, 2 LT, 3 GE (signed), 4 LTU
            and 5 GEU (unsigned), and 6 and 7 are reserved.
J           major 26, bits 24:0 off25. ``PC = PC + 4 * sext(off25)``.
CALL        major 27, as J, and ``r31 =`` the fall-through address.
==========  =============================================================

System operations
~~~~~~~~~~~~~~~~~

Major 28 (SYS) has bits 24:20 rd, 19:15 ra, 14:11 fn, 10:5 cr and 4:0 imm5.
Fields an operation does not name are zero. Operations marked S need supervisor
mode and trap with PRIVILEGE in user mode.

===  ======  ==  ==============================================================
fn   Name        Effect
===  ======  ==  ==============================================================
0    JR          ``PC = ra & ~3``
1    CALLR       ``r31 =`` fall-through address, ``PC = ra & ~3``
2    RET         ``PC = r31 & ~3``, a return for the return stack
3    RETI    S   return from interrupt, see `Interrupts`_
4    RTE     S   ``PC = EPC``, ``STATUS = TSTATUS``
5    TRAP        trap with cause TRAP and code imm5
6    ISYNC       later bundles are fetched again after this one commits
7    WFI     S   wait for an interrupt, see `Interrupts`_
8    BKPT        breakpoint, cause BREAKPOINT unless a debugger halts
9    MTC     S   ``CR[cr] = ra``
10   MFC     S   ``rd = CR[cr]``
11   MTI         ``i[imm5[1:0]] = ra & 0xFFFF_F000``, imm5[4:2] zero
12   MFI         ``rd = i[imm5[1:0]]``, imm5[4:2] zero
===  ======  ==  ==============================================================

BKPT traps with BREAKPOINT while the debugger has not set DCTRL.BKPT_EN. With
BKPT_EN set, the bundle commits with BKPT as a NOP and the core halts after it.

MTC to a read-only register, and MTC or MFC naming a reserved cr, make the
bundle illegal. A bundle holding MTC commits, and the bundles after it are
fetched again. All later bundles thus see the new value. MFC reads the value
after all older bundles have committed.

Zero-overhead loops
~~~~~~~~~~~~~~~~~~~

LOOP (major 29) sets up loop n:

======  ======  ==============================================================
Bits    Field   Meaning
======  ======  ==============================================================
24      n       0 for LOOP0 (inner), 1 for LOOP1 (outer)
23      imm     when 1, the count is u10 in bits 22:13. When 0, the count is
                register ra in bits 22:18, and bits 17:13 are zero
12:0    len     body length in words, 1 to 8191
======  ======  ==============================================================

The body starts at the fall-through address F of the LOOP bundle. LOOP sets
``LSn = F``, ``LEn = F + 4 * len`` and ``LCn = count``. With a count of zero the
body is skipped and ``PC = LEn``.

After each bundle that commits without a taken control transfer, the loop
registers are checked with the fall-through address F of that bundle, using the
values from before the bundle:

1. Where ``LC0 != 0`` and ``F == LE0``, LC0 decreases by one. Where it is still
   not zero, ``PC = LS0`` and the check ends.
2. Otherwise, where ``LC1 != 0`` and ``F == LE1``, LC1 decreases by one. Where it
   is still not zero, ``PC = LS1``.

A bundle that writes the registers of loop n (LOOPn, or MTC to LSn, LEn or LCn)
takes no back edge of loop n. A taken branch, jump, call or return in the last
bundle of a body leaves the count unchanged. A body must lie wholly inside the
loop, and ``LEn`` is then the fall-through address of the last bundle of the
body.

Traps
-----

A trap is taken at the commit point of the bundle that causes it, and the
bundle writes nothing (`Execution order inside a bundle`_). The core then sets:

- ``EPC =`` the address of the bundle, except for TRAP, where EPC is its
  fall-through address
- ``CAUSE`` as below, ``FADDR`` as below
- ``TSTATUS = STATUS``, then ``STATUS.USER = 0`` and ``STATUS.IE = 0``
- ``PC = VBASE + 0x400``

No other operation of a bundle holding TRAP takes effect, and TRAP is normally
written alone. A trap inside a trap handler overwrites EPC, TSTATUS, CAUSE and
FADDR.

CAUSE
~~~~~

=======  ========  =======================================================
Bits     Field     Meaning
=======  ========  =======================================================
4:0      code      the table below
6:5      slot      the slot of the operation that trapped, 0 for bundle-wide
                   causes
12:8     tcode     imm5 of TRAP, else zero
=======  ========  =======================================================

====  ================  ========================================  ============
Code  Name              Event                                     FADDR
====  ================  ========================================  ============
1     ILLEGAL           illegal bundle, or RETI with no running   bundle PC
                        level (slot 2)
2     FETCH_REGION      a bundle word in an ITCM region that is   word address
                        not LIVE
3     FETCH_UNMAPPED    a bundle word outside ITCM and DRAM       word address
4     FETCH_MPU         execute permission refused                word address
5     FETCH_BUS         I-cache fill of a bundle word failed      word address
6     LOAD_MISALIGNED                                             data address
7     STORE_MISALIGNED                                            data address
8     LOAD_UNMAPPED                                               data address
9     STORE_UNMAPPED                                              data address
10    LOAD_MPU                                                    data address
11    STORE_MPU                                                   data address
12    LOAD_BUS          D-cache fill for the load failed          data address
13    PRIVILEGE         supervisor operation or register access   bundle PC or
                        in user mode                              data address
14    TRAP              TRAP                                      bundle PC
15    BREAKPOINT        BKPT with no debugger halt                bundle PC
====  ================  ========================================  ============

Fetch causes come first, because the bits of the bundle cannot be trusted. They
report the first word of the bundle, in address order, that faults, and words
after the E word are not part of the bundle. For one word the order is
FETCH_UNMAPPED, FETCH_MPU, FETCH_REGION, FETCH_BUS. The length of such a bundle
counts its words up to and including the faulting word. ILLEGAL comes next.
Among the operation causes the lowest slot wins.

Interrupts
----------

Sixty-four sources reach the core through mz_irq. Each source has an enable
and a priority from 0 to 7, where 0 is the most urgent. The sources, their
pending rules and the registers are given in Interface specification
(Interrupt registers).

The running level is the priority of the handler that runs, or 8 when no
handler runs. ILEVEL reads it. A source can be taken when it is pending and
enabled, its priority is lower than the running level, STATUS.IE is set, the
core runs and no core-reset sequence is under way. A request whose priority is
equal to or greater than the running level waits. A handler is thus preempted
only by a more urgent one.

An interrupt is taken between two bundles, not inside one. All older bundles
have committed whole, and the interrupted bundle and all younger ones write
nothing and run again after RETI. The interrupt is taken in preference to a
trap of the interrupted bundle, which then traps when it runs again. Entry does
the following:

- pushes the level, the interrupted PC and STATUS onto the level stack of
  mz_irq, where the interrupted PC is the address of the next bundle to run,
  after loop back edges
- sets ``STATUS.USER = 0`` and leaves STATUS.IE alone
- sets the running level to the priority of the source
- clears the pending bit of an edge source (16 to 31)
- sets ``PC = VBASE + 16 * source``

EPC, TSTATUS, CAUSE, FADDR, the loop registers, the immediate registers and the
address generators are left alone. A handler that uses them saves them itself. A
trap inside a handler uses EPC and TSTATUS as usual. Because STATUS.IE stays
set, a more urgent source can preempt a handler before its first bundle, with no
software prologue.

The level stack has one entry per priority, and a preempting request is always
more urgent than the running one. At most eight levels are therefore running.
RETI pops the top level. It sets PC and STATUS to the values pushed at its
entry and the running level to the next less urgent running level, or 8.
Because RETI is a transfer, its bundle takes no loop back edge.

RETI with no handler running traps with cause ILLEGAL and slot 2. It ranks as
an operation cause of slot 2, after PRIVILEGE. A fault of slot 1 wins over it,
and the slot tells it apart from an illegal encoding (slot 0).

RETI issues only when all stores of older bundles have left the store buffer.
A store of an earlier bundle to a core-local register has then taken effect,
and a handler that clears the pending bit of its source and returns in the
next bundle is not entered again for the same event.

STATUS.IE masks interrupt entry only. It does not stop a source from becoming
pending and does not affect WFI.

WFI commits and then no bundle issues until a source is pending and enabled
with a priority below the running level, whatever STATUS.IE holds, or the
debugger halts the core. A WFI that commits while such a source is pending does
not wait. Where STATUS.IE is set, the interrupt is then taken with the bundle
after the WFI as the interrupted PC. Where it is clear, execution goes on after
the WFI. Software that tests a flag and then sleeps clears IE across the test
and the WFI to avoid losing a wake-up.

Control registers
-----------------

=====  ========  ===  ==============================================================
cr     Name      RW   Contents
=====  ========  ===  ==============================================================
0      STATUS    RW   bit 0 IE, bit 1 USER, other bits zero
1      EPC       RW   trap return address, bits 1:0 zero
2      CAUSE     RW   last trap cause
3      FADDR     RW   last fault address
4      TSTATUS   RW   STATUS before the last trap
5      VBASE     RW   vector base, bits 10:0 zero
6      LS0       RW   loop 0 start, bits 1:0 zero
7      LE0       RW   loop 0 end, bits 1:0 zero
8      LC0       RW   loop 0 count
9      LS1       RW   loop 1 start
10     LE1       RW   loop 1 end
11     LC1       RW   loop 1 count
12     AGBREV    RW   bit g selects bit-reverse mode for AGg, bits 31:8 zero
13     ILEVEL    R    running interrupt level, 0 to 7, or 8 when none
32+4g  AGg.BASE  RW   base address
33+4g  AGg.LEN   RW   modulo length in bytes, 0 for linear
34+4g  AGg.STRD  RW   signed stride in bytes
35+4g  AGg.IDX   RW   index in bytes
=====  ========  ===  ==============================================================

Writes to bits shown as zero are dropped. CAUSE thus keeps bits 12:8 and 6:0.
AGBREV is not a register of an address generator for the bundle rules. Numbers
14 to 31 are reserved. Reset values are given under `Architectural state`_.

Assembly syntax
---------------

The assembler under ``dv/asm`` takes one bundle per line, with the operations
separated by ``|``, for example::

       lih   i0, 0x00100
       movi  r2, i0:0x040 | movi r3, 0
   loop:
       dmac  r8, r4, r6, 15 | dmac r9, r4, r7, 15 | ld r4, ag0
       bne   r2, r3, loop

Slot placement, fillers and the immediate forms are given in Assembler and
reference model (Source lines, Operands).
