Assembler and reference model
=============================

We write test programs for the core in a small assembly language and turn them
into an image with ``dv/asm/mzasm.py``. The testbench loads the image through the
host port, and the reference model in ``dv/model`` runs the same image bundle by
bundle. The assembler needs only Python 3 and its standard library.

Source lines
------------

Each line holds at most one bundle. The operations of a bundle are separated by
``|``, and the end of the line ends the bundle. A line can start with one or more
labels (``name:``), and a comment runs from ``;`` or ``#`` to the end of the line.
Mnemonics, register names and control register names are not case sensitive.

The assembler places each operation in the first slot at or after the slot of the
previous operation that has its unit, and then sets P and E. A slot that is
skipped costs no word, except that a gap of two slots before an operation gets one
NOP word, because P can skip only one slot. Two kinds of filler can be written:

- ``nop`` is a real NOP word in the next slot
- ``.`` leaves the next slot empty without a word, so ``. | add r1, r2, r3`` puts
  the add in slot 1 with P set

Operations must be written in slot order. ``add r1, r2, r3 | j loop`` is one
bundle of two words, while ``j loop | add r1, r2, r3`` is rejected because no slot
is left for the add.

Operands
~~~~~~~~

=================  =========================================================
Operand            Syntax
=================  =========================================================
data register      ``r0`` to ``r31``
pair               the even register, ``r4`` for r4:r5
immediate reg.     ``i0`` to ``i3``
address generator  ``ag0`` to ``ag7``
control register   a name from the table below, or its number
K                  ``expr`` (signed 12 bits), ``zx:expr`` (zero-extended,
                   0 to 4095) or ``ik:expr`` (fused with ik, 0 to 4095)
memory             ``[ra]``, ``[ra+K]`` or ``[ra-expr]``
target             a label or an absolute address expression
=================  =========================================================

A plain K outside -2048 to 2047 is an error, so ``andi r1, r2, zx:0xFFF`` must say
that it wants zero extension. Expressions use decimal, ``0x`` and ``0b`` numbers,
labels, ``.equ`` names, the operators ``+ - * / % << >> & | ^ ~`` and
parentheses. ``hi(x)`` gives bits 31:12 of x and ``lo(x)`` bits 11:0, so any
constant loads as::

       lih   i3, hi(0x12345678)
       movi  r1, i3:lo(0x12345678)

Control register names are ``status``, ``epc``, ``cause``, ``faddr``,
``tstatus``, ``vbase``, ``ls0``, ``le0``, ``lc0``, ``ls1``, ``le1``, ``lc1``,
``agbrev``, ``ilevel`` and ``agN.base``, ``agN.len``, ``agN.strd``, ``agN.idx``
for N from 0 to 7.

Operations
----------

==================================  ====================================================
Syntax                              Mnemonics and notes
==================================  ====================================================
``nop``                             any slot
``op rd, ra, rb``                   add, sub, and, or, xor, andn, sll, srl, sra, min,
                                    max, minu, maxu, adds, subs, seq, sne, slt, sltu,
                                    sge, sgeu, shb
``abs rd, ra``
``op rd, ra, u5``                   slli, srli, srai, with u5 from 0 to 31
``shbi rd, ra, s6``                 s6 from -32 to 31, which selects fn 35 or 99
``sat rd, ra, bits``                bits from 1 to 32, encoded as u5 = bits - 1
``op rd, ra, K``                    addi, andi, ori, xori, slti, sltiu
``movi rd, K``
``lih ik, imm20``                   imm20 from 0 to 0xFFFFF
``op rd, ra, rb``                   mul, mulh, mulhu, mulq
``op rd, ra, rb``                   mulw, mulwu, with rd a pair
``op rd, rp, rt, sh``               dmac, dmacs, with sh from 0 to 63
``dmul rd, ra, rb, rc, sh``         sh from 0 to 31
``op rd, rp, rb``                   fsr, fsl
``op rd, rp, u5``                   fsri, fsli
``cls rd, ra``
``op rd, ra, pos, len``             exts, extu, ins, with len from 1 to 32
``op rd, [ra+K]``, ``op rd, agN``   lb, lbu, lh, lhu, lw, ld
``op rs, [ra+K]``, ``op rs, agN``   sb, sh, sw, sd
``op ra, rb, target``               beq, bne, blt, bge, bltu, bgeu, also written br.eq,
                                    br.ne, br.lt, br.ge, br.ltu and br.geu
``j target``, ``call target``
``jr ra``, ``callr ra``
``op``                              ret, reti, rte, isync, wfi, bkpt
``trap code``                       code from 0 to 31
``mtc cr, ra``, ``mfc rd, cr``
``mti ik, ra``, ``mfi rd, ik``
``op count, end``                   loop0, loop1, with count a register or 0 to 1023
                                    and end the address after the last body bundle
==================================  ====================================================

For ``ld`` and ``sd`` the register is a pair. Branch and jump targets are encoded
relative to the first word of the bundle, and ``loop0`` and ``loop1`` encode the
body length from the fall-through address of the bundle to ``end``.

Checks
~~~~~~

Each error names the source line. The assembler rejects an operand out of range,
an odd pair register, an operation with no slot left for it, ``pos + len`` above
32, a loop with an empty body and a target out of branch range. Within a bundle it
rejects two writes of one data register (a pair counts as both registers and a
call counts as a write of r31), two writes of one immediate register, two memory
operations on one address generator, an ``mtc`` to a register of a generator that
a memory operation of the bundle uses, and two writes of one loop.

Directives
----------

=====================  =============================================================
Directive              Effect
=====================  =============================================================
``.org ADDR``          sets the address of the current section
``.section NAME``      switches to ``itcm`` (from 0x0), ``dtcm`` (from 0x0010_0000) or
                       ``dram`` (from 0x8000_0000), each with a separate address
``.word``, ``.half``,  one or more values, which must be aligned to their size
``.byte``
``.space N``           skips N bytes
``.align N``           aligns to N bytes, N a power of two
``.equ NAME VALUE``    defines a name, a comma after the name is allowed
``.entry [ADDR]``      sets the boot PC, the current address when ADDR is absent
``.region R STATE``    sets ITCM region R to ``loading``, ``sealed`` or ``live``
``.ways N``            converted I-cache ways, 0 to 3, for region 4
``.bundle``            a raw bundle, only with ``--raw``
=====================  =============================================================

A byte written twice is an error. Each ITCM region that the image writes is made
LIVE unless ``.region`` says otherwise.

Raw bundles
~~~~~~~~~~~

Illegal-bundle tests need words that the normal path refuses. With ``--raw`` the
directive ``.bundle`` takes words separated by ``|``, each written ``{P,E}``
followed by an operation or by a number for bits 29:0::

   .bundle {1,0} addi r1, r0, 1 | {1,1} addi r2, r0, 2
   .bundle {0,1} 0x3C000000

P and E are placed exactly as written. The operations of a raw bundle skip the
slot, pair, field and duplicate-write checks, but each field must still fit its
width.

Image format
------------

The image is a text file with one item per line. Lines starting with ``#`` are
comments.

===================  ==================================================================
Line                 Meaning
===================  ==================================================================
``boot ADDR``        the boot PC, in hex, always the first line
``ways N``           converted I-cache ways
``live R``           ITCM region R is committed LIVE after loading
``sealed R``         ITCM region R is left SEALED
``ADDR WORD``        a 32-bit little-endian word at a 4-byte aligned address, both in
                     hex with eight digits
===================  ==================================================================

Words are sorted by address. Bytes of a word that the source did not write are
zero. Regions that are not named stay LOADING.

Running and disassembling
-------------------------

The usual commands are::

   python3 dv/asm/mzasm.py test.s -o test.img
   python3 dv/asm/mzasm.py --raw illegal.s -o illegal.img
   python3 dv/asm/mzasm.py --dis test.img

The disassembler prints one bundle per line in the syntax above, with ``.`` for
slots that P skipped and absolute addresses for targets. A bundle that does not
decode is printed as a ``.bundle`` line, so its output assembles back to the same
image with ``--raw``.

The standalone runner ``mzsim`` runs an image in the reference model. It is built
with ``dv/model/build.sh [BUILD_DIR]``, which also builds ``libmzmodel.so`` for
Python tests::

   mzsim IMAGE [--max-bundles N] [--dump-dtcm ADDR LEN] [--stop-on-trap]
               [--irq BUNDLE SOURCE] [--irq-level SOURCE LEVEL] [--trace]

A test ends with ``trap 31``. The runner stops there, or at the bundle limit
(1,000,000 by default), or on any trap with ``--stop-on-trap``. It prints
``stop`` with the reason, the bundle count, PC, all data, immediate and
control registers, and one ``mem ADDR WORD`` line per word of each
``--dump-dtcm`` range. ADDR is a full address, and any memory can be dumped.

==============  ================================================
Exit status     Meaning
==============  ================================================
0               ``trap 31``, or a trap with ``--stop-on-trap``
1               bundle limit, or WFI with no interrupt left
2               bad arguments or image
3               model error
==============  ================================================

``--irq BUNDLE SOURCE`` takes interrupt SOURCE before the given bundle, or at
once when the core waits in WFI. The model does no priority arbitration. The
caller decides which source is taken. ``--irq-level`` sets the running priority
that ILEVEL shows while the handler of a source runs.

Reference model
---------------

The model in ``dv/model/mz_model.c`` runs one bundle per ``mzm_step`` call and
keeps a record of what the bundle wrote, which the testbench compares with the
retire record of the RTL. The SystemVerilog imports are in
``dv/tb/mz_model_dpi.svh`` and the record field numbers in
``dv/tb/mz_model_fields.svh``.

========  ====================================================================
Step      Result
========  ====================================================================
0         the bundle committed
1         the bundle trapped
2         the core waits after WFI, and nothing ran
-1        model error, out of memory
-2        model error, interrupt stack overflow
-4        model error, interrupt source out of range
========  ====================================================================

A model error (a negative result) stops the model until ``mzm_reset``. A
trapped bundle has LEN equal to the number of words fetched, up to and including
a word whose fetch faulted, and the WORD entry of a faulting word is zero.

Beyond the binding calls the model has ``mzm_clear_memory`` (system reset of the
memories, region states and mailbox), ``mzm_set_itcm_ways``,
``mzm_set_irq_level``, ``mzm_waiting`` and ``mzm_irq_depth``. ``mzm_reset``
resets only the core. Memory contents and region states survive it.

The model holds DRAM as a sparse array and treats the core-local register block
as the mailbox view given in Interface specification (Host registers), with the
interrupt, MPU, cache and DMA blocks of Interface specification (Core-local
blocks). Core writes to registers that are read-only for the core are dropped,
and offsets that the core view marks ``--`` are reserved for core data
accesses. The model checks every fetch and data access against the active MPU
set and raises the MPU causes. It raises FETCH_BUS or LOAD_BUS only where the
testbench arms a bus error with ``mzm_bus_error`` for the next step.

The Python tests are run with::

   python3 -m unittest discover -s dv/model/tests
   python3 -m unittest discover -s dv/asm/tests

They compile the model into ``MZ_MODEL_BUILD`` when it is set, and into a folder
under the system temporary directory otherwise.
