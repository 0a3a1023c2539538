#!/usr/bin/env python3

import argparse
import os
import random
import sys

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1

# Function codes from mz_pkg
ALU_FN = {
    "ADD": 0, "SUB": 1, "AND": 2, "OR": 3, "XOR": 4, "ANDN": 5, "SLL": 6,
    "SRL": 7, "SRA": 8, "MIN": 9, "MAX": 10, "MINU": 11, "MAXU": 12,
    "ADDS": 13, "SUBS": 14, "SEQ": 15, "SNE": 16, "SLT": 17, "SLTU": 18,
    "SGE": 19, "SGEU": 20, "SHB": 21, "ABS": 22, "SLLI": 32, "SRLI": 33,
    "SRAI": 34, "SHBI": 35, "SAT": 36,
}
MUL_FN = {"MUL": 0, "MULH": 1, "MULHU": 2, "MULQ": 3, "MULW": 4, "MULWU": 5}
DMAC_FORM = {"DMAC": 0, "DMACS": 1}
XSH_OP = {"FSR": 0, "FSL": 1, "FSRI": 2, "FSLI": 3, "CLS": 4, "EXTS": 5, "EXTU": 6, "INS": 7}


def s32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def s16(value):
    value &= 0xFFFF
    return value - (1 << 16) if value >> 15 else value


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat32(value):
    return max(INT32_MIN, min(INT32_MAX, value))


# ALU

def shb(ra, amount):
    """Bi-directional shift of ra by a signed amount in -32 to 31."""
    value = s32(ra)
    if amount >= 0:
        return sat32(value * (1 << amount)) & MASK32
    n = -amount
    return ((value + (1 << (n - 1))) >> n) & MASK32


def alu(fn, ra, rb):
    a, b = s32(ra), s32(rb)
    ua, ub = ra & MASK32, rb & MASK32
    shamt = rb & 31
    if fn == ALU_FN["ADD"]:
        return (a + b) & MASK32
    if fn == ALU_FN["SUB"]:
        return (a - b) & MASK32
    if fn == ALU_FN["AND"]:
        return ua & ub
    if fn == ALU_FN["OR"]:
        return ua | ub
    if fn == ALU_FN["XOR"]:
        return ua ^ ub
    if fn == ALU_FN["ANDN"]:
        return ua & ~ub & MASK32
    if fn in (ALU_FN["SLL"], ALU_FN["SLLI"]):
        return (ua << shamt) & MASK32
    if fn in (ALU_FN["SRL"], ALU_FN["SRLI"]):
        return ua >> shamt
    if fn in (ALU_FN["SRA"], ALU_FN["SRAI"]):
        return (a >> shamt) & MASK32
    if fn == ALU_FN["MIN"]:
        return min(a, b) & MASK32
    if fn == ALU_FN["MAX"]:
        return max(a, b) & MASK32
    if fn == ALU_FN["MINU"]:
        return min(ua, ub)
    if fn == ALU_FN["MAXU"]:
        return max(ua, ub)
    if fn == ALU_FN["ADDS"]:
        return sat32(a + b) & MASK32
    if fn == ALU_FN["SUBS"]:
        return sat32(a - b) & MASK32
    if fn == ALU_FN["SEQ"]:
        return int(ua == ub)
    if fn == ALU_FN["SNE"]:
        return int(ua != ub)
    if fn == ALU_FN["SLT"]:
        return int(a < b)
    if fn == ALU_FN["SLTU"]:
        return int(ua < ub)
    if fn == ALU_FN["SGE"]:
        return int(a >= b)
    if fn == ALU_FN["SGEU"]:
        return int(ua >= ub)
    if fn in (ALU_FN["SHB"], ALU_FN["SHBI"]):
        return shb(ra, sext(rb, 6))
    if fn == ALU_FN["ABS"]:
        return sat32(abs(a)) & MASK32
    if fn == ALU_FN["SAT"]:
        u5 = rb & 31
        return max(-(1 << u5), min((1 << u5) - 1, a)) & MASK32
    raise ValueError(f"ALU function {fn}")


# MULTIPLY

def mul32(fn, ra, rb):
    signed_product = s32(ra) * s32(rb)
    unsigned_product = (ra & MASK32) * (rb & MASK32)
    if fn == MUL_FN["MUL"]:
        return signed_product & MASK32
    if fn == MUL_FN["MULH"]:
        return (signed_product >> 32) & MASK32
    if fn == MUL_FN["MULHU"]:
        return unsigned_product >> 32
    if fn == MUL_FN["MULQ"]:
        return sat32((signed_product + (1 << 30)) >> 31) & MASK32
    if fn == MUL_FN["MULW"]:
        return signed_product & MASK64
    if fn == MUL_FN["MULWU"]:
        return unsigned_product
    raise ValueError(f"MUL function {fn}")


# DUAL MULTIPLY-ACCUMULATE

def dual_sum(x0, x1, t):
    return s32(x0) * s16(t) + s32(x1) * s16(t >> 16)


def dmac(form, three_reg, sh, x0, x1, t, acc):
    total = dual_sum(x0, x1, t)
    assert -(1 << 48) <= total < (1 << 48)
    shifted = total >> sh
    if three_reg:
        return sat32(shifted) & MASK32
    if form == DMAC_FORM["DMAC"]:
        return (s32(acc) + shifted) & MASK32
    if form == DMAC_FORM["DMACS"]:
        return sat32(s32(acc) + shifted) & MASK32
    raise ValueError(f"DMAC form {form}")


# COMPLEX SHIFTS

def xshift(op, lo, hi, amount, pos, length, old):
    pair = ((hi & MASK32) << 32) | (lo & MASK32)
    ra = lo & MASK32
    if op in (XSH_OP["FSR"], XSH_OP["FSRI"]):
        return (pair >> amount) & MASK32
    if op in (XSH_OP["FSL"], XSH_OP["FSLI"]):
        return ((pair << amount) >> 32) & MASK32
    if op == XSH_OP["CLS"]:
        sign = ra >> 31
        count = 0
        for bit in range(30, -1, -1):
            if (ra >> bit) & 1 != sign:
                break
            count += 1
        return count
    # A field past bit 31 is cut at bit 31, and its missing upper bits read as zero.
    field_mask = (1 << length) - 1
    field = (ra >> pos) & field_mask
    if op == XSH_OP["EXTU"]:
        return field
    if op == XSH_OP["EXTS"]:
        return sext(field, length) & MASK32
    if op == XSH_OP["INS"]:
        place = (field_mask << pos) & MASK32
        return (old & ~place & MASK32) | ((ra << pos) & place)
    raise ValueError(f"XSH op {op}")


# SELF-CHECK
# Results the instruction set defines for corner operands, checked before any
# vector is written.

def self_check():
    checks = [
        (mul32(MUL_FN["MULQ"], 0x80000000, 0x80000000), 0x7FFFFFFF),
        (mul32(MUL_FN["MULW"], 0xFFFFFFFF, 0xFFFFFFFF), 1),
        (mul32(MUL_FN["MULWU"], 0xFFFFFFFF, 0xFFFFFFFF), 0xFFFFFFFE00000001),
        (dual_sum(0x80000000, 0x80000000, 0x80008000), 1 << 47),
        (dmac(0, 0, 0, 0x80000000, 0x80000000, 0x80008000, 0), 0),
        (dmac(1, 0, 0, 0x80000000, 0x80000000, 0x80008000, 0), 0x7FFFFFFF),
        (dmac(1, 0, 48, 0x80000000, 0x80000000, 0x80008000, 5), 5),
        (dmac(0, 0, 63, 0x7FFFFFFF, 0, 0x00008000, 3), 2),
        (alu(ALU_FN["SAT"], 0x00012345, 15), 0x7FFF),
        (alu(ALU_FN["SAT"], 0x80000000, 15), 0xFFFF8000),
        (alu(ALU_FN["SAT"], 0x80000000, 31), 0x80000000),
        (alu(ALU_FN["ABS"], 0x80000000, 0), 0x7FFFFFFF),
        (alu(ALU_FN["SHB"], 0x00000003, 0x3F), 2),
        (alu(ALU_FN["SHB"], 0xFFFFFFFD, 0x3F), 0xFFFFFFFF),
        (alu(ALU_FN["SHB"], 0x40000000, 1), 0x7FFFFFFF),
        (alu(ALU_FN["SHB"], 0x7FFFFFFF, 0x20), 0),
        (alu(ALU_FN["SHB"], 0x80000000, 0x20), 0),
        (xshift(XSH_OP["CLS"], 0, 0, 0, 0, 1, 0), 31),
        (xshift(XSH_OP["CLS"], 0x40000000, 0, 0, 0, 1, 0), 0),
        (xshift(XSH_OP["FSL"], 0x80000000, 0x00000001, 1, 0, 1, 0), 3),
        (xshift(XSH_OP["EXTS"], 0x00000F00, 0, 0, 8, 4, 0), 0xFFFFFFFF),
        (xshift(XSH_OP["INS"], 0x5, 0, 0, 4, 3, 0xFFFFFFFF), 0xFFFFFFDF),
    ]
    for index, (got, want) in enumerate(checks):
        if got != want:
            sys.exit(f"exu_model: self-check {index} gives {got:#x}, expected {want:#x}")


# STIMULUS

CORNERS32 = [
    0x00000000, 0x00000001, 0x00000002, 0x7FFFFFFF, 0x7FFFFFFE, 0x80000000,
    0x80000001, 0xFFFFFFFF, 0xFFFFFFFE, 0x40000000, 0xC0000000, 0x0000FFFF,
    0xFFFF0000, 0x00008000, 0xFFFF8000, 0x00007FFF, 0x55555555, 0xAAAAAAAA,
]


def operand(rng):
    choice = rng.random()
    if choice < 0.25:
        return rng.choice(CORNERS32)
    if choice < 0.40:
        # small magnitude, either sign
        return rng.randint(-(1 << rng.randint(0, 20)), 1 << rng.randint(0, 20)) & MASK32
    if choice < 0.50:
        # near a saturation bound
        return (rng.choice([INT32_MAX, INT32_MIN]) + rng.randint(-1 << 16, 1 << 16)) & MASK32
    return rng.getrandbits(32)


def gen_alu(rng, count):
    vectors = []
    extremes = [0x00000000, 0x00000001, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000,
                0x40000000, 0xC0000000, 0x3FFFFFFF, 0xBFFFFFFF, 0x00000003, 0xFFFFFFFD]
    for fn in (ALU_FN["SHB"], ALU_FN["SHBI"]):
        for amount in range(-32, 32):
            for ra in extremes:
                rb = amount & 0x3F
                if fn == ALU_FN["SHBI"]:
                    rb = amount & MASK32
                vectors.append((fn, ra, rb))
    for u5 in range(32):
        for ra in extremes:
            vectors.append((ALU_FN["SAT"], ra, u5))
    for fn in ALU_FN.values():
        for ra in CORNERS32:
            for rb in CORNERS32:
                vectors.append((fn, ra, rb if fn not in (ALU_FN["SAT"], ALU_FN["SHBI"]) else rb & 31))
    immediate_fns = {ALU_FN["SLLI"], ALU_FN["SRLI"], ALU_FN["SRAI"], ALU_FN["SAT"]}
    functions = list(ALU_FN.values())
    for _ in range(count):
        fn = rng.choice(functions)
        ra = operand(rng)
        if fn in immediate_fns:
            rb = rng.randint(0, 31)
        elif fn == ALU_FN["SHBI"]:
            rb = rng.randint(-32, 31) & MASK32
        elif fn == ALU_FN["ABS"]:
            rb = 0
        else:
            rb = operand(rng)
        vectors.append((fn, ra, rb))
    return [(fn, ra, rb, alu(fn, ra, rb)) for fn, ra, rb in vectors]


def gen_mul(rng, count):
    vectors = []
    for fn in MUL_FN.values():
        for ra in CORNERS32:
            for rb in CORNERS32:
                vectors.append((fn, ra, rb))
    functions = list(MUL_FN.values())
    for _ in range(count):
        vectors.append((rng.choice(functions), operand(rng), operand(rng)))
    return [(fn, ra, rb, mul32(fn, ra, rb)) for fn, ra, rb in vectors]


def gen_dmac(rng, count):
    vectors = []
    full_scale = [(0x80000000, 0x80000000, 0x80008000),
                  (0x7FFFFFFF, 0x7FFFFFFF, 0x80008000),
                  (0x80000000, 0x80000000, 0x7FFF7FFF),
                  (0x7FFFFFFF, 0x80000000, 0x80007FFF),
                  (0xFFFFFFFF, 0x00000001, 0x0001FFFF)]
    accumulators = [0, 1, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000, 0x40000000, 0xC0000000]
    for x0, x1, t in full_scale:
        for sh in (0, 1, 15, 16, 31, 32, 47, 48, 49, 62, 63):
            for acc in accumulators:
                for form in DMAC_FORM.values():
                    vectors.append((form, 0, sh, x0, x1, t, acc))
                if sh < 32:
                    vectors.append((0, 1, sh, x0, x1, t, acc))
    for _ in range(count):
        three_reg = int(rng.random() < 0.2)
        form = rng.choice(list(DMAC_FORM.values()))
        choice = rng.random()
        if three_reg:
            sh = rng.randint(0, 31)
        elif choice < 0.3:
            sh = rng.choice([0, 1, 15, 16, 17, 31, 32, 33, 47, 48, 63])
        else:
            sh = rng.randint(0, 63)
        t = operand(rng) if rng.random() < 0.5 else (operand(rng) & 0xFFFF) | (operand(rng) << 16) & MASK32
        vectors.append((form, three_reg, sh, operand(rng), operand(rng), t, operand(rng)))
    return [v + (dmac(*v),) for v in vectors]


def gen_xshift(rng, count):
    vectors = []
    for op in (XSH_OP["FSR"], XSH_OP["FSL"], XSH_OP["FSRI"], XSH_OP["FSLI"]):
        for amount in range(32):
            for lo, hi in ((0x89ABCDEF, 0x01234567), (0xFFFFFFFF, 0), (0, 0xFFFFFFFF),
                           (0x80000001, 0x80000001)):
                vectors.append((op, lo, hi, amount, 0, 1, 0))
    for ra in CORNERS32:
        for shift in range(32):
            vectors.append((XSH_OP["CLS"], (ra >> shift) & MASK32, 0, 0, 0, 1, 0))
            vectors.append((XSH_OP["CLS"], s32(ra) >> shift & MASK32, 0, 0, 0, 1, 0))
    for op in (XSH_OP["EXTS"], XSH_OP["EXTU"], XSH_OP["INS"]):
        for pos in range(32):
            for length in range(1, 33):
                vectors.append((op, 0xA5C3F00F ^ (pos * 0x01010101), 0, 0, pos, length,
                                0x3C5AA5C3))
    ops = list(XSH_OP.values())
    for _ in range(count):
        op = rng.choice(ops)
        pos = rng.randint(0, 31)
        length = rng.randint(1, 32)
        if rng.random() < 0.75 and pos + length > 32:
            length = rng.randint(1, 32 - pos)
        vectors.append((op, operand(rng), operand(rng), rng.randint(0, 31), pos, length,
                        operand(rng)))
    return [v + (xshift(*v),) for v in vectors]


GENERATORS = {"alu": gen_alu, "mul32": gen_mul, "dmac": gen_dmac, "xshift": gen_xshift}
SEEDS = {"alu": 101, "mul32": 202, "dmac": 303, "xshift": 404}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder for the vector files")
    parser.add_argument("--count", type=int, default=100000, help="random vectors per unit")
    parser.add_argument("--seed", type=int, default=0, help="added to each unit's fixed seed")
    args = parser.parse_args()

    self_check()
    os.makedirs(args.out, exist_ok=True)
    for unit, generate in GENERATORS.items():
        rng = random.Random(SEEDS[unit] + args.seed)
        vectors = generate(rng, args.count)
        with open(os.path.join(args.out, f"{unit}.vec"), "w", encoding="ascii") as out:
            for vector in vectors:
                out.write(" ".join(f"{field:x}" for field in vector) + "\n")
        print(f"exu_model: {len(vectors)} {unit} vectors")


if __name__ == "__main__":
    main()
