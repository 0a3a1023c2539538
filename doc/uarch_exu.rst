Execute leaf units
==================

The execute stage of each slot is built from four leaf units in
``rtl/core/exu``. mz_exu places an ALU in each slot and the other three in
slots 0 and 1, and it owns the bypass network, the pipeline registers around
the units and branch resolution. The ALU and the complex shifter are
combinational and finish in EX1. The 32x32 multiplier returns its result in
EX2, and the dual multiply-accumulate returns its result in EX3. Each
operation behaves as Instruction set defines it.

ALU
---

One 33-bit adder serves ADD, SUB, ADDS, SUBS and all compares. The operands
are extended by their sign for signed operations and by zero for MINU, MAXU,
SLTU and SGEU, so bit 32 of ``a - b`` is the less-than flag in both cases
and bits 32 and 31 differing is the saturation flag of ADDS and SUBS. MIN and
MAX select an operand with the same flag.

SHB and SHBI take the signed amount from ``b_i[5:0]``, because the decoder
passes the SHBI immediate sign-extended. A left shift is checked with a mask
of the top ``s + 1`` bits, which must all equal the sign bit or the result
saturates. A right shift by ``n`` is computed as ``(a >>> n) + a[n-1]``,
which equals ``(a + 2^(n-1)) >>> n`` without a 33-bit add in front of the
shifter. SAT uses the same masking with the mask ``~0 << u5``, and its
saturated values are the mask itself and its complement. ABS saturates only
for 0x8000_0000.

Function codes outside ``mz_alu_fn_e`` give zero. The value does not commit,
because the decoder marks them illegal.

Complex shifter
---------------

Each operation except CLS is bits 31:0 of a 64-bit value shifted right by 0
to 32, so one funnel shifter is shared:

============  ===================  ================
Operation     Funnel input         Right shift
============  ===================  ================
FSR, FSRI     ``{hi, lo}``         amount
FSL, FSLI     ``{hi, lo}``         32 - amount
EXTS, EXTU    ``{0, lo}``          pos
INS           ``{lo, 0}``          32 - pos
============  ===================  ================

The field mask is ``len`` ones, shifted up by ``pos`` for INS. EXTS takes its
sign bit directly from ``lo[pos + len - 1]`` in parallel with the shifter. CLS
is a five-level leading-zero count of ``lo[30:0]`` XOR the sign bit.

A field with ``pos + len > 32`` makes the bundle illegal (Instruction set,
Illegal bundles), and mz_decode marks it so. The shifter cuts such a field at
bit 31, but the value does not commit.

32x32 multiplier
----------------

Each operand is split into a 17-bit high piece, extended by its sign for the
signed forms and by zero for MULHU and MULWU, and a 16-bit unsigned low
piece. EX1 forms the four partial products as plain ``*`` on these pieces,
so synthesis builds four 17x17 arrays side by side, and registers them
(131 bits). EX2 adds the four products at their weights together with one
more term, 2\ :sup:`30` for MULQ and zero otherwise, in a single carry-save
tree and a 64-bit carry-propagate adder. The rounding constant therefore costs
no second carry chain.

MULQ can overflow only for 0x8000_0000 times 0x8000_0000. EX1 compares both
operands with 0x8000_0000 and registers one flag, and EX2 selects 0x7FFF_FFFF
with it instead of examining the top bits of the sum.

Dual multiply-accumulate
------------------------

Each 32x16 product is split as in the multiplier, into a signed 16x16
product of the high half and a 17x16 product of the unsigned low half. All
four partial products fit in 32 bits and are registered at the end of EX1.

EX2 adds the four at their weights into the 49-bit sum, again one carry-save
tree and one carry-propagate adder. The sum lies between
-2\ :sup:`47` + 2\ :sup:`16` and 2\ :sup:`47`. In the same cycle it is
narrowed into a 34-bit addend, which is registered at the end of EX2:

- The sum is shifted arithmetically by ``sh``. Because of the range above, a
  shift of 48 or more gives 0 or -1.
- For the saturating forms the shifted value is clamped to 33 bits
  (-2\ :sup:`32` to 2\ :sup:`32` - 1). A value outside that range saturates
  for any accumulator, and the clamped value gives the same saturated result.
- DMAC takes bits 31:0 of the shifted value instead.

EX3 holds only the accumulate add and the saturation select. The unit
registers ``acc_i``, the EX2 accumulator after the late bypass of mz_exu, in
each cycle, so both operands of the add come from flops.

- The addend is added to the sign-extended accumulator in 34 bits. DMUL adds
  zero instead of the accumulator.
- DMACS and DMUL saturate when bits 33 to 31 of the total differ. DMAC takes
  bits 31:0.

Interfaces
----------

=========  ============  =====  =====================================================
Unit       Port          Dir    Use
=========  ============  =====  =====================================================
mz_alu     fn_i          in     ``mz_alu_fn_e``
           a_i, b_i      in     ra, and rb or the decoded immediate
           result_o      out    EX1 result
mz_xshift  valid_i       in     an operation enters EX1, read by the assertions only
           op_i          in     ``mz_xsh_op_e``
           lo_i, hi_i    in     pair ``{hi, lo}``, or ra in ``lo_i``
           amount_i      in     funnel amount, rb[4:0] or fn[4:0]
           pos_i, len_i  in     field position 0 to 31 and length 1 to 32
           old_i         in     rd, read by INS
           result_o      out    EX1 result
mz_mul32   valid_i       in     an operation enters EX1
           fn_i          in     ``mz_mul_fn_e``
           a_i, b_i      in     EX1 operands
           advance_i     in     EX1 moves to EX2 at the end of the cycle
           result_o      out    EX2 result, 64 bits for MULW and MULWU, else
                                zero-extended
mz_dmac    valid_i       in     an operation enters EX1
           form_i        in     ``DmacWrap`` or ``DmacSat``, ignored for DMUL
           three_reg_i   in     DMUL
           sh_i          in     shift 0 to 63, 0 to 31 for DMUL
           x0_i, x1_i    in     rp.even and rp.odd, or ra and rb
           t_i           in     rt or rc
           advance_i     in     EX1 moves to EX2 and EX2 to EX3 at the end of
                                the cycle
           acc_i         in     EX2 accumulator after the late bypass, registered
                                in the unit in every cycle
           result_o      out    EX3 result
=========  ============  =====  =====================================================

The multi-cycle units have ``clk_i`` and ``rst_ni`` as well. Their valid bits
and operation fields are reset, and their data registers load only when
``advance_i`` and the valid bit of the stage are both high. All registers hold
while ``advance_i`` is low, and the EX1 inputs may change freely during a stall.
There is no flush input. A flushed operation is dropped by mz_exu, which stops
looking at the result.

Each unit takes the configuration parameter ``Cfg`` so that mz_exu can
instantiate them alike. None of the four has a configurable option.

Timing
------

The synthesis figures of the four units, each from ``make synth UNIT=<unit>``,
are given in Implementation (Results).

Verification
------------

The testbenches in ``dv/unit/exu`` compare each unit with a Python model written
from Instruction set on exact integers. The model first checks itself against
the values that Instruction set states (MULQ of 0x8000_0000 squared, two
full-scale products that cannot overflow the 49-bit sum, and others) and then
writes directed vectors
and at least 100,000 random vectors per unit on fixed seeds. The directed
vectors include:

- SHB and SHBI for each amount from -32 to 31 on the extreme operands.
- SAT for each ``u5``, and each ALU function on a table of corner operands.
- Each multiply function on the same table, including MULQ of 0x8000_0000
  squared.
- DMAC, DMACS and DMUL on full-scale operands (rp = {0x8000_0000,
  0x8000_0000}, rt = 0x8000_8000 and others) for shifts 0, 1, 15, 16, 31, 32,
  47, 48, 49, 62 and 63 with accumulators at both saturation bounds.
- Each funnel amount, CLS on shifted corner values and each pos and len of
  the field operations.

The testbenches of mz_mul32 and mz_dmac hold ``advance_i`` low on a quarter of
the cycles, insert bubbles and drive random values on all inputs that are not
in use. A register that loads while stalled then corrupts a result. Each
result is checked in each cycle that its operation spends in the output
stage. A run fails on any mismatch, on a vector that was not checked and on
any assertion.

``make test-exu`` builds and runs all four. ``EXU_SEED`` adds to the fixed
seeds and ``EXU_COUNT`` sets the number of random vectors.
