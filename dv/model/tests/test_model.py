import ctypes
import random
import unittest

from modelharness import (CAUSE, CREG, DRAM, DTCM, MASK32, Model, load_const, s32, sat32,
                          setup_regs, u32)

CORNERS = [0, 1, 2, 3, 0x7FFF_FFFF, 0x8000_0000, 0x8000_0001, 0xFFFF_FFFF, 0xFFFF_FFFE,
           0x1234_5678, 0x89AB_CDEF, 0x0000_FFFF, 0xFFFF_0000, 0x0000_8000, 0xFFFF_8000,
           31, 32, 33, 63, 0xFFFF_FFE0, 0x4000_0000, 0xC000_0000]


def values(count=24, seed=1):
    generator = random.Random(seed)
    return CORNERS + [generator.getrandbits(32) for _ in range(count)]


def run_batch(cases, results, pair_results=()):
    """Runs each (inits, line) case and returns the stored result registers per case."""
    source = load_const(30, DTCM)
    stride = 4 * len(results) + 8 * len(pair_results)
    for inits, line in cases:
        source += setup_regs(inits) + line + "\n"
        offset = 0
        for r in results:
            source += f"sw r{r}, [r30+{offset}]\n"
            offset += 4
        for r in pair_results:
            source += f"sd r{r}, [r30+{offset}]\n"
            offset += 8
        source += f"addi r30, r30, {stride}\n"
    source += "trap 31\n"
    model = Model(source)
    status = model.run(limit=200000)
    if status != "end":
        raise AssertionError(f"batch stopped with {status}")
    out = []
    for i in range(len(cases)):
        base = DTCM + i * stride
        row = [model.read(base + 4 * j, 4) for j in range(len(results))]
        row += [model.read(base + 4 * len(results) + 8 * j, 8) for j in range(len(pair_results))]
        out.append(row)
    return out


def shb_ref(a, s):
    a = s32(a)
    if s >= 0:
        return sat32(a * (1 << s))
    n = -s
    return u32((a + (1 << (n - 1))) >> n)


def sign6(x):
    x &= 63
    return x - 64 if x >= 32 else x


ALU_REF = {
    "add": lambda a, b: u32(a + b),
    "sub": lambda a, b: u32(a - b),
    "and": lambda a, b: a & b,
    "or": lambda a, b: a | b,
    "xor": lambda a, b: a ^ b,
    "andn": lambda a, b: a & ~b & MASK32,
    "sll": lambda a, b: u32(a << (b & 31)),
    "srl": lambda a, b: a >> (b & 31),
    "sra": lambda a, b: u32(s32(a) >> (b & 31)),
    "min": lambda a, b: a if s32(a) < s32(b) else b,
    "max": lambda a, b: a if s32(a) > s32(b) else b,
    "minu": min,
    "maxu": max,
    "adds": lambda a, b: sat32(s32(a) + s32(b)),
    "subs": lambda a, b: sat32(s32(a) - s32(b)),
    "seq": lambda a, b: int(a == b),
    "sne": lambda a, b: int(a != b),
    "slt": lambda a, b: int(s32(a) < s32(b)),
    "sltu": lambda a, b: int(a < b),
    "sge": lambda a, b: int(s32(a) >= s32(b)),
    "sgeu": lambda a, b: int(a >= b),
    "shb": lambda a, b: shb_ref(a, sign6(b)),
}


class AluTest(unittest.TestCase):
    def test_register_forms(self):
        vals = values(8)
        pairs = [(a, b) for a in vals[:18] for b in vals[:18]]
        for name, ref in ALU_REF.items():
            cases = [({1: a, 2: b}, f"{name} r3, r1, r2") for a, b in pairs]
            got = run_batch(cases, [3])
            for (a, b), row in zip(pairs, got):
                self.assertEqual(row[0], ref(a, b), f"{name} 0x{a:08x} 0x{b:08x}")

    def test_abs_and_sat(self):
        vals = values()
        got = run_batch([({1: a}, "abs r3, r1") for a in vals], [3])
        for a, row in zip(vals, got):
            self.assertEqual(row[0], sat32(abs(s32(a))), f"abs 0x{a:08x}")
        self.assertEqual(run_batch([({1: 0x8000_0000}, "abs r3, r1")], [3])[0][0], 0x7FFF_FFFF)
        for bits in (1, 2, 8, 16, 24, 31, 32):
            got = run_batch([({1: a}, f"sat r3, r1, {bits}") for a in vals], [3])
            low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
            for a, row in zip(vals, got):
                self.assertEqual(row[0], u32(max(low, min(high, s32(a)))), f"sat{bits} 0x{a:08x}")

    def test_immediate_shifts(self):
        vals = values(6)
        for amount in (0, 1, 5, 16, 31):
            got = run_batch([({1: a}, f"slli r3, r1, {amount} | srli r4, r1, {amount} | srai r5, r1, {amount}")
                             for a in vals], [3, 4, 5])
            for a, row in zip(vals, got):
                self.assertEqual(row, [u32(a << amount), a >> amount, u32(s32(a) >> amount)])

    def test_bidirectional_shift_immediate(self):
        vals = values(6)
        for amount in (-32, -31, -17, -2, -1, 0, 1, 3, 15, 30, 31):
            got = run_batch([({1: a}, f"shbi r3, r1, {amount}") for a in vals], [3])
            for a, row in zip(vals, got):
                self.assertEqual(row[0], shb_ref(a, amount), f"shbi 0x{a:08x} {amount}")

    def test_shb_rounding_ties(self):
        # right shifts round half up, exact values worked by hand
        cases = [(3, -1, 2), (-3, -1, -1), (5, -2, 1), (6, -2, 2), (-6, -2, -1), (-5, -1, -2),
                 (1, -1, 1), (-1, -1, 0), (0x7FFF_FFFF, -1, 0x4000_0000), (0x8000_0000, -32, 0),
                 (0x7FFF_FFFF, -32, 0), (-1, -32, 0), (1, 31, 0x7FFF_FFFF), (-1, 31, -(1 << 31)),
                 (-2, 31, -(1 << 31)), (0x0001_0000, 15, 0x7FFF_FFFF), (0x0000_FFFF, 15, 0x7FFF_8000)]
        got = run_batch([({1: u32(a), 2: u32(s)}, "shb r3, r1, r2") for a, s, _ in cases], [3])
        for (a, s, expected), row in zip(cases, got):
            self.assertEqual(row[0], u32(expected), f"shb {a} by {s}")

    def test_shb_uses_six_amount_bits(self):
        # amount 0x41 has rb[5:0] = 1, a left shift by one
        got = run_batch([({1: 5, 2: 0x41}, "shb r3, r1, r2"), ({1: 5, 2: 0x3F}, "shb r3, r1, r2")], [3])
        self.assertEqual(got, [[10], [3]])

    def test_immediate_forms(self):
        vals = values(6)
        imms = [0, 1, -1, 2047, -2048, 0x7F, -100]
        refs = {
            "addi": lambda a, k: u32(a + k), "andi": lambda a, k: a & u32(k), "ori": lambda a, k: a | u32(k),
            "xori": lambda a, k: a ^ u32(k), "slti": lambda a, k: int(s32(a) < k),
            "sltiu": lambda a, k: int(a < u32(k)),
        }
        for name, ref in refs.items():
            cases = [({1: a}, f"{name} r3, r1, {k}") for a in vals for k in imms]
            got = run_batch(cases, [3])
            for (a, k), row in zip([(a, k) for a in vals for k in imms], got):
                self.assertEqual(row[0], ref(a, k), f"{name} 0x{a:08x} {k}")

    def test_immediate_extension_and_fusion(self):
        source = """
            lih i1, 0xABCDE
            movi r1, zx:0xFFF | movi r2, -1 | movi r3, i1:0x123
            lih i1, 0x11111 | addi r4, r0, i1:0x001
            sltiu r5, r0, zx:0x800 | andi r6, r2, zx:0x0F0
            trap 31
        """
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(1), 0xFFF)
        self.assertEqual(model.reg(2), 0xFFFF_FFFF)
        self.assertEqual(model.reg(3), 0xABCD_E123)
        # the fused consumer reads i1 from before its bundle
        self.assertEqual(model.reg(4), 0xABCD_E001)
        self.assertEqual(model.imm(1), 0x1111_1000)
        self.assertEqual(model.reg(5), 1)
        self.assertEqual(model.reg(6), 0xF0)


class MultiplyTest(unittest.TestCase):
    def test_mul_forms(self):
        vals = values(10)
        pairs = [(a, b) for a in vals[:20] for b in vals[:20]]
        cases = [({1: a, 2: b}, "mul r3, r1, r2 | mulh r4, r1, r2") for a, b in pairs]
        cases2 = [({1: a, 2: b}, "mulhu r3, r1, r2 | mulq r4, r1, r2") for a, b in pairs]
        cases3 = [({1: a, 2: b}, "mulw r6, r1, r2 | mulwu r8, r1, r2") for a, b in pairs]
        got = run_batch(cases, [3, 4])
        got2 = run_batch(cases2, [3, 4])
        got3 = run_batch(cases3, [], [6, 8])
        for (a, b), r1, r2, r3 in zip(pairs, got, got2, got3):
            signed, unsigned = s32(a) * s32(b), a * b
            q31 = sat32((signed + (1 << 30)) >> 31)
            self.assertEqual(r1, [u32(signed), u32(signed >> 32)], f"mul 0x{a:08x} 0x{b:08x}")
            self.assertEqual(r2, [u32(unsigned >> 32), q31], f"mulhu/mulq 0x{a:08x} 0x{b:08x}")
            self.assertEqual(r3, [signed & (2 ** 64 - 1), unsigned], f"mulw 0x{a:08x} 0x{b:08x}")

    def test_mulq_corner(self):
        got = run_batch([({1: 0x8000_0000, 2: 0x8000_0000}, "mulq r3, r1, r2"),
                         ({1: 0x4000_0000, 2: 1}, "mulq r3, r1, r2"),
                         ({1: 0x8000_0000, 2: 0x7FFF_FFFF}, "mulq r3, r1, r2")], [3])
        self.assertEqual(got, [[0x7FFF_FFFF], [1], [0x8000_0001]])

    def test_pair_write_record(self):
        model = Model(load_const(1, 0xFFFF_FFFF) + load_const(2, 2) + "mulw r6, r1, r2\ntrap 31\n")
        model.run()
        record = model.records[-2]
        self.assertEqual(record["RD_WE"][0], 1)
        self.assertEqual(record["RD_PAIR"][0], 1)
        self.assertEqual(record["RD"][0], 6)
        self.assertEqual(record["RD_LO"][0], 0xFFFF_FFFE)
        self.assertEqual(record["RD_HI"][0], 0xFFFF_FFFF)


def dmac_sum(even, odd, coeff):
    low, high = coeff & 0xFFFF, coeff >> 16
    low = low - 0x10000 if low >= 0x8000 else low
    high = high - 0x10000 if high >= 0x8000 else high
    return s32(even) * low + s32(odd) * high


class DualMacTest(unittest.TestCase):
    def check(self, even, odd, coeff, acc, shift):
        got = run_batch([({4: even, 5: odd, 6: coeff, 8: acc, 9: acc},
                          f"dmac r8, r4, r6, {shift} | dmacs r9, r4, r6, {shift}")], [8, 9])[0]
        total = dmac_sum(even, odd, coeff) >> shift
        self.assertEqual(got, [u32(acc + total), sat32(s32(acc) + total)],
                         f"dmac 0x{even:08x} 0x{odd:08x} 0x{coeff:08x} acc 0x{acc:08x} sh {shift}")

    def test_full_scale_sum_needs_49_bits(self):
        # two products of +2^46 give 2^47
        self.assertEqual(dmac_sum(0x8000_0000, 0x8000_0000, 0x8000_8000), 1 << 47)
        got = run_batch([({4: 0x8000_0000, 5: 0x8000_0000, 6: 0x8000_8000, 8: 0, 9: 0},
                          "dmac r8, r4, r6, 0 | dmacs r9, r4, r6, 0")], [8, 9])[0]
        self.assertEqual(got, [0, 0x7FFF_FFFF])
        got = run_batch([({4: 0x8000_0000, 5: 0x8000_0000, 6: 0x8000_8000, 8: 0, 9: 0},
                          "dmac r8, r4, r6, 17 | dmacs r9, r4, r6, 16")], [8, 9])[0]
        self.assertEqual(got, [0x4000_0000, 0x7FFF_FFFF])
        for shift in (0, 15, 16, 17, 31, 46, 47, 48, 63):
            self.check(0x8000_0000, 0x8000_0000, 0x8000_8000, 0, shift)
            self.check(0x8000_0000, 0x7FFF_FFFF, 0x8000_7FFF, 0x8000_0000, shift)

    def test_shift_of_48_or_more(self):
        for shift in (48, 55, 63):
            self.check(0x8000_0000, 0x8000_0000, 0x8000_8000, 5, shift)
            self.check(0x8000_0000, 0x0000_0000, 0x0000_7FFF, 5, shift)

    def test_random(self):
        generator = random.Random(7)
        for _ in range(40):
            self.check(generator.getrandbits(32), generator.getrandbits(32), generator.getrandbits(32),
                       generator.getrandbits(32), generator.choice([0, 1, 14, 15, 16, 30, 31, 32, 40]))

    def test_saturation_of_accumulator(self):
        self.check(0x7FFF_FFFF, 0x7FFF_FFFF, 0x7FFF_7FFF, 0x7FFF_FFFF, 15)
        self.check(0x8000_0000, 0x8000_0000, 0x7FFF_7FFF, 0x8000_0000, 15)
        self.check(0x0001_0000, 0, 0x0000_0001, 0x7FFF_FFFF, 0)

    def test_dmul(self):
        generator = random.Random(9)
        cases = [(0x8000_0000, 0x8000_0000, 0x8000_8000, 0), (0x8000_0000, 0x8000_0000, 0x8000_8000, 16),
                 (0x8000_0000, 0x8000_0000, 0x8000_8000, 17), (0x7FFF_FFFF, 0x8000_0000, 0x8000_7FFF, 31)]
        cases += [(generator.getrandbits(32), generator.getrandbits(32), generator.getrandbits(32),
                   generator.randrange(32)) for _ in range(40)]
        got = run_batch([({1: a, 2: b, 3: c}, f"dmul r4, r1, r2, r3, {s}") for a, b, c, s in cases], [4])
        for (a, b, c, s), row in zip(cases, got):
            self.assertEqual(row[0], sat32(dmac_sum(a, b, c) >> s))


class ComplexShiftTest(unittest.TestCase):
    def test_funnel(self):
        vals = values(6)
        pairs = list(zip(vals, reversed(vals)))
        for amount in (0, 1, 12, 31, 32 + 3):
            cases = [({4: lo, 5: hi, 2: amount}, f"fsr r6, r4, r2 | fsl r7, r4, r2") for lo, hi in pairs]
            got = run_batch(cases, [6, 7])
            for (lo, hi), row in zip(pairs, got):
                whole, n = (hi << 32) | lo, amount & 31
                self.assertEqual(row, [u32(whole >> n), u32((whole << n) >> 32)])
        for amount in (0, 7, 31):
            cases = [({4: lo, 5: hi}, f"fsri r6, r4, {amount} | fsli r7, r4, {amount}") for lo, hi in pairs]
            got = run_batch(cases, [6, 7])
            for (lo, hi), row in zip(pairs, got):
                whole = (hi << 32) | lo
                self.assertEqual(row, [u32(whole >> amount), u32((whole << amount) >> 32)])

    def test_cls(self):
        cases = {0: 31, 0xFFFF_FFFF: 31, 1: 30, 0x7FFF_FFFF: 0, 0x8000_0000: 0, 0xC000_0000: 1,
                 0x0000_FFFF: 15, 0xFFFF_8000: 16, 0x4000_0000: 0, 0x2000_0000: 1}
        got = run_batch([({1: a}, "cls r3, r1") for a in cases], [3])
        for (a, expected), row in zip(cases.items(), got):
            self.assertEqual(row[0], expected, f"cls 0x{a:08x}")

    def test_fields(self):
        vals = values(4)
        for pos, length in ((0, 1), (0, 32), (4, 8), (31, 1), (16, 16), (3, 29), (20, 5)):
            cases = [({1: a, 3: 0xA5A5_5A5A}, f"exts r4, r1, {pos}, {length} | extu r5, r1, {pos}, {length}\n"
                      f"ins r3, r1, {pos}, {length}") for a in vals]
            got = run_batch(cases, [4, 5, 3])
            mask = (1 << length) - 1
            for a, row in zip(vals, got):
                field = (a >> pos) & mask
                signed = field - (1 << length) if field >> (length - 1) else field
                inserted = (0xA5A5_5A5A & ~(mask << pos) & MASK32) | ((a & mask) << pos)
                self.assertEqual(row, [u32(signed), field, inserted], f"field {pos},{length} 0x{a:08x}")


class LoadStoreTest(unittest.TestCase):
    def test_sizes_and_extension(self):
        source = f"""
            .section dtcm
        data: .word 0x8081F2F3, 0x11223344, 0xCAFEBABE
            .section itcm
            {load_const(1, DTCM)}
            lb r2, [r1+0] | lbu r3, [r1+1]
            lh r4, [r1+0] | lhu r5, [r1+2]
            lw r6, [r1+4] | ld r8, [r1+0]
            lb r10, [r1+7] | lh r11, [r1+6]
            trap 31
        """
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(2), 0xFFFF_FFF3)
        self.assertEqual(model.reg(3), 0xF2)
        self.assertEqual(model.reg(4), 0xFFFF_F2F3)
        self.assertEqual(model.reg(5), 0x8081)
        self.assertEqual(model.reg(6), 0x1122_3344)
        self.assertEqual((model.reg(8), model.reg(9)), (0x8081_F2F3, 0x1122_3344))
        self.assertEqual(model.reg(10), 0x11)
        self.assertEqual(model.reg(11), 0x1122)

    def test_stores_and_record(self):
        source = load_const(1, DTCM + 0x40) + load_const(2, 0xA1B2_C3D4) + load_const(3, 0x1122_3344) + """
            sb r2, [r1+0] | sh r2, [r1+2]
            sw r2, [r1+4] | sd r2, [r1+8]
            trap 31
        """
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.read(DTCM + 0x40, 4), 0xC3D4_00D4)
        self.assertEqual(model.read(DTCM + 0x44, 4), 0xA1B2_C3D4)
        self.assertEqual(model.read(DTCM + 0x48, 8), 0x1122_3344_A1B2_C3D4)
        first, second = model.records[-3], model.records[-2]
        self.assertEqual([first["ST_VALID"], first["ST_ADDR"], first["ST_SIZE"], first["ST_LO"]],
                         [[1, 1], [DTCM + 0x40, DTCM + 0x42], [0, 1], [0xD4, 0xC3D4]])
        self.assertEqual([second["ST_SIZE"], second["ST_LO"], second["ST_HI"]],
                         [[2, 3], [0xA1B2_C3D4, 0xA1B2_C3D4], [0, 0x1122_3344]])

    def test_bundle_reads_old_state(self):
        source = load_const(1, DTCM) + load_const(2, 0x1111_1111) + load_const(3, 0x2222_2222) + """
            sw r2, [r1+0]
            sw r3, [r1+0] | lw r4, [r1+0]
            add r5, r6, r0 | add r6, r5, r0 | sw r3, [r1+8]
            sw r2, [r1+16] | sb r3, [r1+16]
            trap 31
        """
        model = Model(source.replace("add r5, r6, r0 | add r6, r5, r0",
                                     "movi r5, 5 | movi r6, 6\nadd r5, r6, r0 | add r6, r5, r0"))
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(4), 0x1111_1111)
        self.assertEqual(model.read(DTCM, 4), 0x2222_2222)
        self.assertEqual((model.reg(5), model.reg(6)), (6, 5))
        # slot 2 provides the shared byte
        self.assertEqual(model.read(DTCM + 16, 4), 0x1111_1122)

    def test_dram_access(self):
        source = load_const(1, DRAM + 0x1000) + load_const(2, 0x5566_7788) + """
            sw r2, [r1+-4]
            lw r3, [r1+-4]
            trap 31
        """
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(3), 0x5566_7788)
        self.assertEqual(model.read(DRAM + 0xFFC, 4), 0x5566_7788)


class LoadChoiceTest(unittest.TestCase):
    SYNC = DTCM + 0x1FF00

    def setUp(self):
        self.lib = Model("trap 31\n").lib
        self.lib.mzm_choice_value.restype = ctypes.c_uint
        self.lib.mzm_open_alt.argtypes = [ctypes.c_uint]
        self.lib.mzm_open_byte.argtypes = [ctypes.c_uint, ctypes.c_ubyte]
        self.lib.mzm_take_load.argtypes = [ctypes.c_int, ctypes.c_uint, ctypes.c_uint]

    def choices(self, r):
        count = self.lib.mzm_choice_count(r)
        if count <= 0:
            return count
        return sorted(self.lib.mzm_choice_value(r, k, 1) << 32 | self.lib.mzm_choice_value(r, k, 0)
                      for k in range(count))

    def test_sync_word_gives_every_value_since_the_last_step(self):
        model = Model(load_const(1, self.SYNC) + "nop\nlw r2, [r1+0]\nlb r3, [r1+0]\ntrap 31\n")
        model.write32(self.SYNC, 0x11)
        self.lib.mzm_sync_word(self.SYNC)
        for _ in range(3):
            model.step()
        for value in (0x22, 0x80):
            model.write32(self.SYNC, value)
            self.lib.mzm_sync_note()
        model.step()
        self.assertEqual(self.choices(2), [0x11, 0x22, 0x80])
        self.assertEqual(model.reg(2), 0x80)
        model.step()
        self.assertEqual(self.choices(3), [0xFFFF_FF80])

    def test_sync_word_with_too_many_writes_is_undecided(self):
        model = Model(load_const(1, self.SYNC) + "lw r2, [r1+0]\ntrap 31\n")
        self.lib.mzm_sync_word(self.SYNC)
        model.step()
        model.step()
        for value in range(1, 18):
            model.write32(self.SYNC, value)
            self.lib.mzm_sync_note()
        model.step()
        self.assertEqual(self.choices(2), -1)

    def test_open_bytes_after_a_failed_fill(self):
        line = DRAM + 0x2000
        source = load_const(1, line) + load_const(2, 0x5566_7788) + """
            sw r2, [r1+0]
            lw r3, [r1+0]
            lw r4, [r1+0]
            trap 31
        """
        model = Model(source)
        for _ in range(5):
            model.step()
        self.assertEqual(self.lib.mzm_open_byte(line, 0x88), 0)
        self.assertEqual(self.lib.mzm_open_alt(line), -1)
        self.assertEqual(self.lib.mzm_open_byte(line + 1, 0x12), 0)
        self.assertEqual(self.lib.mzm_open_byte(line + 3, 0xA0), 0)
        model.step()
        self.assertEqual(self.choices(3), [0x5566_1288, 0x5566_7788, 0xA066_1288, 0xA066_7788])
        self.assertEqual(model.reg(3), 0x5566_7788)
        self.lib.mzm_take_load(3, 0xA066_1288, 0)
        self.assertEqual(self.lib.mzm_open_alt(line + 1), -1)
        self.assertEqual(model.read(line, 4), 0xA066_1288)
        model.step()
        self.assertEqual(self.choices(4), 0)
        self.assertEqual(model.reg(4), 0xA066_1288)

    def test_store_settles_an_open_byte(self):
        line = DRAM + 0x2040
        model = Model(load_const(1, line) + "sb r0, [r1+1]\nlw r3, [r1+0]\ntrap 31\n")
        model.step()
        model.step()
        self.lib.mzm_open_byte(line + 1, 0x12)
        model.step()
        self.assertEqual(self.lib.mzm_open_alt(line + 1), -1)
        model.step()
        self.assertEqual(self.choices(3), 0)


class StatusLoadTest(unittest.TestCase):
    IC_INV_CTRL = CREG + 0x300C
    DC = CREG + 0x3800
    DMA = CREG + 0x4000
    IDLE, RUN, ENDING = 0, 1, 2
    DONE, ABORTED, ERROR = 1, 2, 4

    def setUp(self):
        self.lib = Model("trap 31\n").lib
        self.lib.mzm_choice_value.restype = ctypes.c_uint
        self.lib.mzm_choice_status.restype = ctypes.c_uint
        self.lib.mzm_take_load.argtypes = [ctypes.c_int, ctypes.c_uint, ctypes.c_uint]
        self.lib.mzm_dcache_error.argtypes = [ctypes.c_int, ctypes.c_uint]
        self.lib.mzm_dma_state.argtypes = [ctypes.c_int] * 3 + [ctypes.c_uint] * 6
        self.lib.mzm_dma_short.argtypes = [ctypes.c_int, ctypes.c_uint, ctypes.c_uint, ctypes.c_int]

    def choices(self, r):
        count = self.lib.mzm_choice_count(r)
        if count <= 0:
            return count
        return sorted(self.lib.mzm_choice_value(r, k, 0) for k in range(count))

    def run_to(self, model, steps):
        for _ in range(steps):
            model.step()

    def channel(self, started=0, phase=0, ends=0, frame=0, landed=0, limit=0, count=0, desc=0):
        self.lib.mzm_dma_state(0, started, phase, ends, frame, landed, limit, count, desc)

    def test_invalidate_busy_is_open_until_a_load_reads_zero(self):
        model = Model(load_const(1, self.IC_INV_CTRL) + load_const(2, 1) + """
            lw r3, [r1+0]
            sw r2, [r1+0]
            lw r4, [r1+0]
            lw r5, [r1+0]
            lw r6, [r1+0]
            trap 31
        """)
        self.run_to(model, 5)
        self.assertEqual(self.choices(3), [0])
        self.assertEqual(self.lib.mzm_choice_status(3), 0x300C)
        self.run_to(model, 2)
        self.assertEqual(self.choices(4), [0, 1])
        self.lib.mzm_take_load(4, 1, 0)
        model.step()
        self.assertEqual(self.choices(5), [0, 1])
        self.lib.mzm_take_load(5, 0, 0)
        model.step()
        self.assertEqual(self.choices(6), [0])

    def test_walk_counts_sets_up_to_its_range(self):
        model = Model(load_const(1, self.DC) + load_const(2, DRAM) + load_const(3, DRAM + 0xFF) + """
            sw r2, [r1+0]
            sw r3, [r1+4]
            movi r4, 1
            sw r4, [r1+8]
            lw r5, [r1+0xC]
            lw r6, [r1+0xC]
            lw r7, [r1+0xC]
            trap 31
        """)
        self.run_to(model, 11)
        self.assertEqual(self.choices(5), [0x001, 0x101, 0x201, 0x301, 0x400, 0x401])
        self.lib.mzm_take_load(5, 0x201, 0)
        model.step()
        self.assertEqual(self.choices(6), [0x201, 0x301, 0x400, 0x401])
        self.lib.mzm_take_load(6, 0x400, 0)
        model.step()
        self.assertEqual(self.choices(7), [0x400])

    def test_error_states_narrow_on_each_load(self):
        model = Model(load_const(1, self.DC) + load_const(2, 1) + """
            lw r3, [r1+0x10]
            lw r4, [r1+0x10]
            lw r5, [r1+0x14]
            sw r2, [r1+0x10]
            lw r6, [r1+0x10]
            lw r7, [r1+0x14]
            trap 31
        """)
        self.run_to(model, 4)
        self.lib.mzm_dcache_error(0, DRAM + 0x47)
        self.lib.mzm_dcache_error(1, DRAM + 0x80)
        model.step()
        self.assertEqual(self.choices(3), [0, 1, 3])
        self.lib.mzm_take_load(3, 1, 0)
        model.step()
        self.assertEqual(self.choices(4), [1, 3])
        self.lib.mzm_take_load(4, 3, 0)
        model.step()
        self.assertEqual(self.choices(5), [DRAM + 0x80])
        self.run_to(model, 2)
        self.assertEqual(self.choices(6), [2])
        model.step()
        self.assertEqual(self.choices(7), [DRAM + 0x80])

    def test_core_reset_clears_the_cache_registers(self):
        model = Model(load_const(1, self.DC) + "lw r3, [r1+0x10]\nlw r4, [r1+0x14]\ntrap 31\n")
        self.run_to(model, 2)
        self.lib.mzm_dcache_error(1, DRAM + 0x80)
        self.lib.mzm_core_reset()
        model.step()
        self.assertEqual(self.choices(3), [0])
        model.step()
        self.assertEqual(self.choices(4), [0])

    def test_channel_status_through_a_run(self):
        model = Model(load_const(1, self.DMA) + load_const(2, 1) + """
            sw r2, [r1+0]
            lw r3, [r1+4]
            lw r4, [r1+4]
            lw r5, [r1+4]
            lw r6, [r1+4]
            trap 31
        """)
        self.run_to(model, 5)
        self.channel(started=1, phase=self.RUN, desc=0x1000)
        model.step()
        self.assertEqual(self.choices(3), [0x01, 0x11])
        self.channel(phase=self.IDLE, ends=self.DONE, count=1, desc=0x1000)
        model.step()
        self.assertEqual(self.choices(4), [0x01, 0x02, 0x11, 0x12])
        self.lib.mzm_take_load(4, 0x01, 0)
        model.step()
        self.lib.mzm_take_load(5, 0x02, 0)
        model.step()
        self.assertEqual(self.choices(6), [0x02])

    def test_channel_error_gives_each_possible_code(self):
        model = Model(load_const(1, self.DMA) + load_const(2, 1) + "sw r2, [r1+0]\nlw r3, [r1+4]\ntrap 31\n")
        self.run_to(model, 5)
        self.channel(started=1, phase=self.ENDING, ends=self.ERROR * 7, frame=1)
        model.step()
        self.assertEqual(self.choices(3), [0x01, 0x11, 0x104, 0x114, 0x204, 0x214, 0x304, 0x314])

    def test_bytes_count_and_desc_in_the_window(self):
        model = Model(load_const(1, self.DMA) + load_const(2, 1) + """
            sw r2, [r1+0]
            lw r3, [r1+0xC]
            lw r4, [r1+0x10]
            lw r5, [r1+8]
            lw r6, [r1+4]
            lw r7, [r1+0xC]
            lw r8, [r1+0x10]
            lw r9, [r1+8]
            trap 31
        """)
        self.channel(desc=0x1000)
        self.run_to(model, 5)
        self.channel(started=1, phase=self.RUN, desc=0x1000, limit=0x300)
        self.channel(phase=self.RUN, landed=0x40, limit=0x300, count=1, desc=0x1020)
        self.channel(phase=self.RUN, landed=0x20, limit=0x300, count=2, desc=0x1040)
        model.step()
        self.assertEqual(self.lib.mzm_choice_count(3), 0)
        self.assertEqual(self.lib.mzm_loose_bits(3), 0x3F0)
        model.step()
        self.assertEqual(self.choices(4), [0, 1, 2])
        self.lib.mzm_take_load(4, 1, 0)
        model.step()
        self.assertEqual(self.choices(5), [0x1000, 0x1020, 0x1040])
        self.channel(phase=self.IDLE, ends=self.DONE, landed=0x60, limit=0x300, count=3, desc=0x1040)
        model.step()
        self.lib.mzm_take_load(6, 0x02, 0)
        model.step()
        self.assertEqual(self.choices(7), [0x60])
        model.step()
        self.assertEqual(self.choices(8), [3])
        model.step()
        self.assertEqual(self.choices(9), [0x1040])

    def test_status_clear_in_the_window_leaves_the_bit_open(self):
        model = Model(load_const(1, self.DMA) + load_const(2, 1) + load_const(10, 2) + """
            sw r2, [r1+0]
            sw r10, [r1+4]
            lw r3, [r1+4]
            sw r10, [r1+4]
            lw r4, [r1+4]
            trap 31
        """)
        self.run_to(model, 7)
        self.channel(started=1, phase=self.RUN)
        self.channel(phase=self.IDLE, ends=self.DONE)
        self.run_to(model, 2)
        self.assertEqual(self.choices(3), [0x00, 0x01, 0x02, 0x10, 0x11, 0x12])
        self.lib.mzm_take_load(3, 0x02, 0)
        self.run_to(model, 2)
        self.assertEqual(self.choices(4), [0x00])

    def test_overlay_start_leaves_the_old_status_legal(self):
        model = Model(load_const(1, self.DMA) + "lw r3, [r1+4]\nlw r4, [r1+4]\nlw r5, [r1+4]\ntrap 31\n")
        self.run_to(model, 2)
        self.channel(started=2, phase=self.ENDING, ends=self.DONE, limit=0x100)
        model.step()
        self.assertEqual(self.choices(3), [0x00, 0x01, 0x02, 0x10, 0x11, 0x12])
        self.lib.mzm_take_load(3, 0x00, 0)
        model.step()
        self.assertEqual(self.choices(4), [0x00, 0x01, 0x02, 0x10, 0x11, 0x12])
        self.lib.mzm_take_load(4, 0x01, 0)
        model.step()
        self.assertEqual(self.choices(5), [0x01, 0x02, 0x11, 0x12])

    def test_abort_of_an_ended_run_may_abort_it(self):
        model = Model(load_const(1, self.DMA) + load_const(2, 1) + load_const(10, 2) + """
            sw r2, [r1+0]
            sw r10, [r1+0]
            lw r3, [r1+4]
            trap 31
        """)
        self.run_to(model, 7)
        self.channel(started=1, phase=self.RUN)
        self.channel(phase=self.IDLE, ends=self.DONE)
        self.run_to(model, 2)
        self.assertEqual(self.choices(3), [0x01, 0x02, 0x08, 0x11, 0x12, 0x18])

    def abort_at_an_end(self, count, landed, desc):
        model = Model(load_const(1, self.DMA) + load_const(2, 1) + load_const(10, 2) + """
            sw r2, [r1+0]
            sw r10, [r1+0]
            lw r3, [r1+4]
            lw r4, [r1+0x10]
            lw r5, [r1+0xC]
            lw r6, [r1+8]
            trap 31
        """)
        self.run_to(model, 7)
        self.channel(started=1, phase=self.RUN, desc=0x1000, limit=0x100)
        self.channel(phase=self.RUN, limit=0x100, count=2, desc=0x1020)
        model.step()
        self.lib.mzm_dma_short(0, 0x100, 0x1000, 0)
        self.channel(phase=self.ENDING, ends=self.ABORTED, limit=0x100, count=2, desc=0x1020)
        model.step()
        self.lib.mzm_take_load(3, 0x08, 0)
        model.step()
        self.assertEqual(self.choices(4), [1, 2])
        self.lib.mzm_take_load(4, count, 0)
        model.step()
        self.assertEqual(self.choices(5), [landed])
        model.step()
        self.assertEqual(self.choices(6), [desc])

    def test_abort_at_a_descriptor_end_may_end_one_short(self):
        self.abort_at_an_end(1, 0x100, 0x1000)

    def test_abort_after_a_descriptor_end_may_end_in_full(self):
        self.abort_at_an_end(2, 0, 0x1020)


def ag_setup(g, base, length, stride, index):
    return (load_const(20, base) + load_const(21, length) + load_const(22, stride) + load_const(23, index)
            + f"mtc ag{g}.base, r20\nmtc ag{g}.len, r21\nmtc ag{g}.strd, r22\nmtc ag{g}.idx, r23\n")


def rev_add(index, stride, size):
    """Reverse-carry addition written out bit by bit, from bit 31 down to the access size."""
    result, carry = 0, 0
    low = size.bit_length() - 1
    for bit in range(31, low - 1, -1):
        total = ((index >> bit) & 1) + ((stride >> bit) & 1) + carry
        result |= (total & 1) << bit
        carry = total >> 1
    return result


class AddressGeneratorTest(unittest.TestCase):
    def run_sequence(self, setup, op, count, extra=""):
        source = setup + extra + "".join(f"{op}\n" for _ in range(count)) + "trap 31\n"
        model = Model(source)
        self.assertEqual(model.run(), "end")
        loads = model.records[-1 - count:-1]
        return model, loads

    def test_linear(self):
        _, records = self.run_sequence(ag_setup(1, DTCM, 0, 4, 0), "sw r0, ag1", 4)
        self.assertEqual([r["ST_ADDR"][0] for r in records], [DTCM, DTCM + 4, DTCM + 8, DTCM + 12])
        self.assertEqual([r["AG_VAL"][0] for r in records], [4, 8, 12, 16])
        self.assertEqual([r["AG_IDX"][0] for r in records], [1] * 4)

    def test_modulo_forward_wrap(self):
        _, records = self.run_sequence(ag_setup(2, DTCM, 16, 4, 8), "sw r0, ag2", 5)
        self.assertEqual([r["ST_ADDR"][0] - DTCM for r in records], [8, 12, 0, 4, 8])
        self.assertEqual([r["AG_VAL"][0] for r in records], [12, 0, 4, 8, 12])

    def test_modulo_backward_wrap(self):
        _, records = self.run_sequence(ag_setup(3, DTCM, 16, u32(-4), 4), "sw r0, ag3", 5)
        self.assertEqual([r["ST_ADDR"][0] - DTCM for r in records], [4, 0, 12, 8, 4])
        self.assertEqual([r["AG_VAL"][0] for r in records], [0, 12, 8, 4, 0])

    def test_modulo_stride_equal_to_length(self):
        _, records = self.run_sequence(ag_setup(0, DTCM, 24, 24, 8), "sw r0, ag0", 2)
        self.assertEqual([r["AG_VAL"][0] for r in records], [8, 8])

    def test_bit_reverse_words(self):
        expected = [int(f"{i:04b}"[::-1], 2) * 4 for i in range(16)]
        setup = ag_setup(5, DTCM + 0x100, 0, 32, 0) + "movi r24, 0x20\nmtc agbrev, r24\n"
        _, records = self.run_sequence(setup, "sw r0, ag5", 17)
        self.assertEqual([r["ST_ADDR"][0] - DTCM - 0x100 for r in records], expected + [0])

    def test_bit_reverse_drops_bits_below_size(self):
        # stride bits below the access size are ignored, as are index bits
        expected = [int(f"{i:04b}"[::-1], 2) * 4 for i in range(16)]
        setup = ag_setup(4, DTCM, 0, 35, 0) + "movi r24, 0x10\nmtc agbrev, r24\n"
        _, records = self.run_sequence(setup, "lw r1, ag4", 16)
        self.assertEqual([r["AG_VAL"][0] for r in records][:-1], expected[1:])
        setup = ag_setup(4, DTCM, 0, 32, 3) + "movi r24, 0x10\nmtc agbrev, r24\n"
        _, records = self.run_sequence(setup, "lb r1, ag4", 1)
        self.assertEqual(records[0]["ST_VALID"], [0, 0])
        self.assertEqual(records[0]["AG_VAL"][0], rev_add(3, 32, 1))

    def test_bit_reverse_halves(self):
        expected = [int(f"{i:04b}"[::-1], 2) * 2 for i in range(16)]
        setup = ag_setup(6, DTCM, 0, 16, 0) + "movi r24, 0x40\nmtc agbrev, r24\n"
        _, records = self.run_sequence(setup, "lh r1, ag6", 16)
        self.assertEqual([r["AG_VAL"][0] for r in records][:-1], expected[1:])

    def test_ag_loads_and_pair(self):
        source = (".section dtcm\n.org 0x100020\n.word 10, 20, 30, 40\n.section itcm\n"
                  + ag_setup(7, DTCM + 0x20, 0, 8, 0) + "ld r2, ag7\nld r6, ag7\ntrap 31\n")
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual([model.reg(r) for r in (2, 3, 6, 7)], [10, 20, 30, 40])
        self.assertEqual(model.cr("ag7.idx"), 16)

    def test_every_size(self):
        source = (".section dtcm\n.org 0x100040\n.word 0x8180F1F2, 0x11223344\n.section itcm\n"
                  + ag_setup(0, DTCM + 0x40, 0, 1, 0) + ag_setup(1, DTCM + 0x40, 0, 2, 0)
                  + ag_setup(2, DTCM + 0x80, 0, 8, 0) + load_const(8, 0xA1B2_C3D4) + load_const(9, 0x0506_0708)
                  + "lb r1, ag0 | lh r3, ag1\nlbu r2, ag0 | lhu r4, ag1\nsb r8, ag0 | sh r8, ag1\n"
                  + "sd r8, ag2\nsw r9, ag2\ntrap 31\n")
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual([model.reg(r) for r in (1, 2, 3, 4)], [0xFFFF_FFF2, 0xF1, 0xFFFF_F1F2, 0x8180])
        self.assertEqual(model.read(DTCM + 0x40, 8), 0x1122_C3D4_81D4_F1F2)
        self.assertEqual(model.read(DTCM + 0x80, 12), 0x0506_0708_0506_0708_A1B2_C3D4)
        self.assertEqual([model.cr(f"ag{g}.idx") for g in range(3)], [3, 6, 16])

    def test_trapped_access_keeps_index(self):
        source = ag_setup(1, DTCM + 2, 0, 4, 0) + "lw r1, ag1\ntrap 31\n"
        model = Model(source)
        self.assertEqual(model.run(stop_on_trap=True), "trap")
        self.assertEqual(model.records[-1]["CAUSE"] & 31, CAUSE["LOAD_MISALIGNED"])
        self.assertEqual(model.records[-1]["AG_WE"], [0, 0])
        self.assertEqual(model.cr("ag1.idx"), 0)


class ControlTransferTest(unittest.TestCase):
    def test_branch_conditions(self):
        pairs = [(1, 2), (2, 1), (5, 5), (0xFFFF_FFFF, 1), (1, 0xFFFF_FFFF), (0x8000_0000, 0x7FFF_FFFF)]
        conds = {"eq": lambda a, b: a == b, "ne": lambda a, b: a != b, "lt": lambda a, b: s32(a) < s32(b),
                 "ge": lambda a, b: s32(a) >= s32(b), "ltu": lambda a, b: a < b, "geu": lambda a, b: a >= b}
        for cond, ref in conds.items():
            for a, b in pairs:
                source = setup_regs({1: a, 2: b}) + f"b{cond} r1, r2, taken\nmovi r3, 1\ntrap 31\ntaken:\nmovi r3, 2\ntrap 31\n"
                model = Model(source)
                self.assertEqual(model.run(), "end")
                self.assertEqual(model.reg(3), 2 if ref(a, b) else 1, f"b{cond} 0x{a:08x} 0x{b:08x}")

    def test_backward_branch_offset(self):
        source = "movi r1, 3\nback: addi r1, r1, -1\nbr.ne r1, r0, back\ntrap 31\n"
        model = Model(source)
        self.assertEqual(model.run(), "end")
        branches = [r for r in model.records if r["PC"] == 8]
        self.assertEqual([r["NEXT_PC"] for r in branches], [4, 4, 16])

    def test_call_return(self):
        source = """
            addi r1, r0, 1 | call sub
            movi r3, 7
            trap 31
        sub:
            movi r2, 5
            ret
        """
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.records[0]["RD"][2], 31)
        self.assertEqual(model.reg(31), 8)
        self.assertEqual((model.reg(1), model.reg(2), model.reg(3)), (1, 5, 7))

    def test_indirect(self):
        source = load_const(5, 0x43) + "callr r5\nmovi r1, 1\ntrap 31\n.org 0x40\njr r31\n"
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.records[2]["NEXT_PC"], 0x40)
        self.assertEqual(model.reg(31), 0x10)
        self.assertEqual(model.reg(1), 1)

    def test_jump_far(self):
        source = "j far\n.org 0x7000\nfar: movi r1, 9\ntrap 31\n"
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(1), 9)


class LoopTest(unittest.TestCase):
    def test_nested(self):
        source = """
            movi r1, 0 | movi r2, 0
            loop1 3, outer
            loop0 4, inner
            addi r1, r1, 1
        inner:
            addi r2, r2, 1
        outer:
            trap 31
        """
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual((model.reg(1), model.reg(2)), (12, 3))
        self.assertEqual((model.cr("lc0"), model.cr("lc1")), (0, 0))

    def test_shared_end(self):
        source = """
            loop1 3, end
            loop0 2, end
            addi r1, r1, 1
        end:
            trap 31
        """
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(1), 6)

    def test_zero_count_skips(self):
        source = "loop0 r5, end\nmovi r1, 1\nmovi r2, 2\nend:\ntrap 31\n"
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual((model.reg(1), model.reg(2)), (0, 0))
        first = model.records[0]
        self.assertEqual(first["NEXT_PC"], 0x10)
        self.assertEqual(first["LOOP_WE"][0], 1)
        self.assertEqual((first["LOOP_START"][0], first["LOOP_END"][0], first["LOOP_COUNT"][0]), (0x8, 0x10, 0))

    def test_back_edge_record(self):
        source = "movi r5, 2\nloop0 r5, end\nmovi r1, 1 | movi r2, 2\nend:\ntrap 31\n"
        model = Model(source)
        self.assertEqual(model.run(), "end")
        body = [r for r in model.records if r["PC"] == 0xC]
        self.assertEqual([r["NEXT_PC"] for r in body], [0xC, 0x14])
        self.assertEqual([r["LOOP_WE"][0] for r in body], [1, 1])
        self.assertEqual([r["LOOP_COUNT"][0] for r in body], [1, 0])
        self.assertEqual(body[0]["LOOP_START"][0], 0xC)

    def test_taken_branch_in_last_bundle(self):
        # the taken branch leaves LC0 at 3, so the body runs four times
        source = """
            loop0 3, end
            addi r1, r1, 1
            addi r2, r2, 1 | beq r2, r0, skip
        end:
            trap 31
        skip:
            j 0x8
        """
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(1), 4)
        self.assertEqual(model.reg(2), 4)

    def test_mtc_blocks_back_edge(self):
        source = """
            movi r9, 9
            loop0 2, end
            addi r1, r1, 1
            addi r2, r2, 1 | mtc lc1, r9
        end:
            trap 31
        """
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual((model.reg(1), model.reg(2)), (2, 2))
        source = """
            movi r9, 9
            loop0 3, end
            addi r1, r1, 1
            addi r2, r2, 1 | mtc lc0, r9
        end:
            trap 31
        """
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual((model.reg(1), model.reg(2)), (1, 1))
        self.assertEqual(model.cr("lc0"), 9)


class SystemTest(unittest.TestCase):
    def test_control_register_masks(self):
        source = load_const(1, 0xFFFF_FFFF) + "".join(f"mtc {name}, r1\n" for name in (
            "tstatus", "epc", "cause", "faddr", "vbase", "ls0", "le0", "lc0", "ls1", "le1", "lc1", "agbrev",
            "ag3.base", "ag3.len", "ag3.strd", "ag3.idx")) + "mfc r2, ilevel\nmfc r3, vbase\n"
        source += "mfc r10, epc\nmfc r11, cause\nmfc r12, faddr\nmfc r13, tstatus\ntrap 31\n"
        model = Model(source)
        self.assertEqual(model.run(), "end")
        expected = {"vbase": 0xFFFF_F800, "ls0": 0xFFFF_FFFC, "le0": 0xFFFF_FFFC,
                    "ls1": 0xFFFF_FFFC, "le1": 0xFFFF_FFFC, "agbrev": 0xFF, "ag3.base": MASK32,
                    "ag3.len": MASK32, "ag3.strd": MASK32, "ag3.idx": MASK32, "lc1": MASK32,
                    }
        for name, value in expected.items():
            self.assertEqual(model.cr(name), value, name)
        self.assertEqual(model.reg(2), 8)
        self.assertEqual(model.reg(3), 0xFFFF_F800)
        self.assertEqual([model.reg(r) for r in (10, 11, 12, 13)], [0xFFFF_FFFC, 0x1F7F, MASK32, 3])
        writes = [(r["CR_IDX"], r["CR_DATA"]) for r in model.records if r["CR_WE"]]
        self.assertIn((5, 0xFFFF_F800), writes)
        self.assertIn((12, 0xFF), writes)

    def test_reset_values(self):
        model = Model("trap 31\n")
        for number in range(64):
            if 14 <= number < 32:
                continue
            self.assertEqual(model.cr(number), 8 if number == 13 else 0, number)
        self.assertEqual(model.pc(), 0)

    def test_trap_entry(self):
        source = load_const(1, 0x800) + "mtc vbase, r1\nmovi r2, 3\nmtc status, r2\nnop\naddi r3, r0, 1 | trap 5\n"
        model = Model(source)
        model.allow_user()
        self.assertEqual(model.run(stop_on_trap=True), "trap")
        record = model.records[-1]
        self.assertEqual(record["LEN"], 2)
        self.assertEqual(record["CAUSE"], 14 | (2 << 5) | (5 << 8))
        self.assertEqual(record["FADDR"], record["PC"])
        self.assertEqual(record["NEXT_PC"], 0xC00)
        self.assertEqual(record["RD_WE"], [0, 0, 0])
        self.assertEqual(model.cr("epc"), record["PC"] + 8)
        self.assertEqual(model.cr("tstatus"), 3)
        self.assertEqual(model.cr("status"), 0)
        self.assertEqual(model.reg(3), 0)

    def test_breakpoint(self):
        model = Model("nop\nbkpt\n")
        self.assertEqual(model.run(stop_on_trap=True), "trap")
        self.assertEqual(model.records[-1]["CAUSE"], 15 | (2 << 5))
        self.assertEqual(model.cr("epc"), 4)
        self.assertEqual(model.cr("faddr"), 4)

    def test_user_mode_privilege(self):
        for op in ("mfc r1, status", "mtc epc, r0", "rte", "wfi", "reti"):
            source = "movi r2, 2\nmtc status, r2\nnop\n" + op + "\n"
            model = Model(source)
            model.allow_user()
            self.assertEqual(model.run(stop_on_trap=True), "trap", op)
            record = model.records[-1]
            self.assertEqual(record["CAUSE"], 13 | (2 << 5), op)
            self.assertEqual(record["FADDR"], record["PC"], op)
            self.assertEqual(model.cr("tstatus"), 2)
            self.assertEqual(model.cr("status"), 0)

    def test_rte(self):
        source = load_const(1, 0x40) + "movi r2, 3\nmovi r5, 1 | mtc epc, r1\nmtc tstatus, r2\nrte\ntrap 31\n.org 0x40\nmovi r4, 4\ntrap 31\n"
        model = Model(source)
        model.allow_user()
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(4), 4)
        self.assertEqual(model.cr("tstatus"), 3)
        self.assertEqual(model.cr("epc"), 0x4C)

    def test_immediate_moves(self):
        source = load_const(1, 0x1234_5FFF) + "mti i2, r1\nlih i0, 0xFFFFF | mfi r2, i2\nmfi r3, i0\ntrap 31\n"
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(2), 0x1234_5000)
        self.assertEqual(model.reg(3), 0xFFFF_F000)

    def test_isync_is_plain(self):
        model = Model("movi r1, 1\nisync\nmovi r2, 2\ntrap 31\n")
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(2), 2)


class InterruptTest(unittest.TestCase):
    def test_wfi_and_entry(self):
        source = load_const(1, 0x800) + """
            mtc vbase, r1
            movi r2, 1
            mtc status, r2
            wfi
            movi r3, 3
            trap 31
            .org 0x830
            movi r4, 4
            mfc r5, ilevel
            reti
        """
        model = Model(source)
        model.lib.mzm_set_irq_level(3, 2)
        self.assertEqual(model.run(), "wfi")
        wfi_record = model.records[-1]
        self.assertEqual(wfi_record["NEXT_PC"], wfi_record["PC"] + 8)
        status, _ = model.step()
        self.assertEqual(status, 2)
        model.lib.mzm_irq(3)
        self.assertEqual(model.pc(), 0x830)
        self.assertEqual(model.lib.mzm_irq_depth(), 1)
        self.assertEqual(model.run(), "end")
        self.assertEqual((model.reg(3), model.reg(4), model.reg(5)), (3, 4, 2))
        self.assertEqual(model.cr("ilevel"), 8)
        self.assertEqual(model.cr("tstatus"), 1)
        self.assertEqual(model.lib.mzm_irq_depth(), 0)

    def test_entry_clears_user(self):
        source = load_const(1, 0x800) + "mtc vbase, r1\nmovi r2, 3\nmtc status, r2\nnop\nnop\n.org 0x800\nmfc r6, status\nreti\n"
        model = Model(source)
        model.allow_user()
        for _ in range(6):
            model.step()
        self.assertEqual(model.cr("status"), 3)
        model.lib.mzm_irq(0)
        model.step()
        self.assertEqual(model.reg(6), 1)
        model.step()
        self.assertEqual(model.cr("status"), 3)
        self.assertEqual(model.pc(), 0x20)


    def test_reti_without_level(self):
        model = Model("movi r1, 1\nreti\ntrap 31\n")
        model.step()
        status, record = model.step()
        self.assertEqual(status, 1)
        self.assertEqual(record["CAUSE"], 1 | (2 << 5))
        self.assertEqual(record["FADDR"], record["PC"])
        self.assertEqual(record["NEXT_PC"], 0x400)
        self.assertEqual(model.cr("epc"), record["PC"])

    def test_reti_drains_older_stores_only(self):
        source = load_const(1, CREG + 0x1000) + load_const(9, 0x800) + """
            mtc vbase, r9
            movi r2, 1
            mtc status, r2
            nop
            nop
            trap 31
            .org 0x800
            sw r2, [r1+0x008]
            reti
            .org 0x840
            . | sw r2, [r1+0x008] | reti
        """
        model = Model(source)
        for _ in range(6):
            model.step()
        model.lib.mzm_irq(0)
        model.step()
        self.assertEqual(model.lib.mzm_irq_unsettled(), 1)
        model.step()
        self.assertEqual(model.lib.mzm_irq_unsettled(), 0)
        self.assertEqual(model.cr("ilevel"), 8)
        model.lib.mzm_irq(4)
        model.step()
        self.assertEqual(model.lib.mzm_irq_unsettled(), 1)

    def test_model_errors(self):
        model = Model("nop\n")
        model.lib.mzm_irq(64)
        self.assertEqual(model.step()[0], -4)
        model.lib.mzm_reset(0)
        for _ in range(16):
            model.lib.mzm_irq(1)
        self.assertEqual(model.lib.mzm_irq_depth(), 16)
        model.lib.mzm_irq(1)
        self.assertEqual(model.step()[0], -2)


class InterruptControllerTest(unittest.TestCase):
    def configure(self, extra=""):
        source = load_const(1, CREG + 0x1000) + load_const(2, 0x0000_0018) + load_const(3, 0x0000_0005) + \
            load_const(4, 0x3000_0000) + load_const(5, 0x0000_0050) + f"""
            sw r2, [r1+0x010]
            sw r3, [r1+0x014]
            sw r4, [r1+0x020]
            sw r5, [r1+0x040]
            sw r4, [r1+0x008]
            lw r6, [r1+0x010] | lw r7, [r1+0x014]
            lw r8, [r1+0x020] | lw r9, [r1+0x000]
            lw r10, [r1+0x008]
            {extra}
            wfi
        """
        model = Model(source)
        self.assertEqual(model.run(), "wfi")
        return model

    def test_registers(self):
        model = self.configure()
        self.assertEqual(model.reg(6), 0x18)
        self.assertEqual(model.reg(7), 0x5)
        self.assertEqual(model.reg(8), 0x3000_0000)
        self.assertEqual(model.reg(9), 0x3000_0000)
        self.assertEqual(model.reg(10), 0)

    def test_doorbell_and_line_legality(self):
        model = self.configure("movi r11, 1\nmtc status, r11")
        lib = model.lib
        self.assertEqual(lib.mzm_irq_legal(3), 2)
        model.write32(CREG + 0x40, 0x38)
        self.assertEqual(lib.mzm_irq_legal(3), 0)
        self.assertEqual(lib.mzm_irq_legal(4), 0)
        self.assertEqual(lib.mzm_irq_legal(5), 3)
        lib.mzm_set_irq_lines(0x5)
        self.assertEqual(lib.mzm_irq_legal(32), 0)
        self.assertEqual(lib.mzm_irq_best(), 3)
        lib.mzm_irq(3)
        self.assertEqual(model.cr("ilevel"), 0)
        self.assertEqual(lib.mzm_irq_legal(4), 5)
        self.assertEqual(lib.mzm_irq_best(), -1)

    def test_priority_order(self):
        model = self.configure("movi r11, 1\nmtc status, r11")
        lib = model.lib
        model.write32(CREG + 0x40, 0x10)
        lib.mzm_set_irq_lines(0x1)
        self.assertEqual(lib.mzm_irq_best(), 4)
        lib.mzm_irq(32)
        self.assertEqual(model.cr("ilevel"), 0)
        self.assertEqual(lib.mzm_irq_legal(4), 5)

    def test_edge_source_cleared_at_entry(self):
        model = self.configure("movi r11, 1\nmtc status, r11")
        lib = model.lib
        self.assertEqual(lib.mzm_irq_pending(0), 0x3000_0000)
        lib.mzm_set_irq_lines(0)
        lib.mzm_irq(28)
        self.assertEqual(lib.mzm_irq_pending(0), 0x2000_0000)
        self.assertEqual(model.cr("ilevel"), 0)
        model.write32(CREG + 0x40, 0x80)
        lib.mzm_irq(7)
        self.assertEqual(model.cr("ilevel"), 3)

    def test_masked_and_wfi_wake_without_ie(self):
        source = load_const(1, CREG + 0x1000) + """
            movi r2, 1
            sw r2, [r1+0x014]
            lw r3, [r1+0x014]
            wfi
            movi r4, 4
            trap 31
        """
        model = Model(source)
        self.assertEqual(model.run(), "wfi")
        self.assertEqual(model.lib.mzm_irq_legal(32), 2)
        model.lib.mzm_set_irq_lines(1)
        self.assertEqual(model.lib.mzm_irq_legal(32), 4)
        self.assertEqual(model.lib.mzm_irq_best(), -1)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(4), 4)

    def test_wfi_with_request_pending_does_not_wait(self):
        source = load_const(1, CREG + 0x1000) + """
            movi r2, 1
            sw r2, [r1+0x014]
            lw r3, [r1+0x014]
            wfi
            movi r4, 4
            trap 31
        """
        model = Model(source)
        model.lib.mzm_set_irq_lines(1)
        self.assertEqual(model.run(), "end")

    def test_store_not_yet_drained(self):
        model = self.configure("movi r11, 1\nmtc status, r11\nsw r0, [r1+0x010]")
        lib = model.lib
        model.write32(CREG + 0x40, 0x8)
        self.assertEqual(lib.mzm_irq_unsettled(), 1)
        self.assertEqual(lib.mzm_irq_legal(3), 0)
        self.assertEqual(lib.mzm_irq_best(), -1)
        lib.mzm_irq_settle()
        self.assertEqual(lib.mzm_irq_legal(3), 3)

    def test_active_mask_and_reti(self):
        source = load_const(1, CREG + 0x1000) + load_const(9, 0x800) + """
            mtc vbase, r9
            movi r2, 1
            mtc status, r2
            nop
            trap 31
            .org 0x800
            lw r5, [r1+0x040]
            reti
        """
        model = Model(source)
        for _ in range(6):
            model.step()
        model.lib.mzm_set_irq_level(0, 6)
        model.lib.mzm_irq(0)
        model.step()
        self.assertEqual(model.reg(5), 0x40)
        model.step()
        self.assertEqual(model.cr("ilevel"), 8)


class EdgeSourceTest(unittest.TestCase):
    def start(self, extra=""):
        source = load_const(1, CREG + 0x1000) + load_const(2, 0x0001_0000) + f"""
            sw r2, [r1+0x010]
            lw r3, [r1+0x010]
            movi r4, 1
            mtc status, r4
            {extra}
            wfi
            trap 31
        """
        model = Model(source)
        self.assertEqual(model.run(), "wfi")
        return model

    def test_rising_input_makes_pending(self):
        lib = self.start().lib
        lib.mzm_irq_edges(0x1)
        self.assertEqual(lib.mzm_irq_pending(0), 0x1_0000)
        self.assertEqual(lib.mzm_irq_best(), 16)
        lib.mzm_irq(16)
        lib.mzm_irq_edges(0x1)
        self.assertEqual(lib.mzm_irq_pending(0), 0)
        lib.mzm_irq_edges(0x0)
        lib.mzm_irq_edges(0x1)
        self.assertEqual(lib.mzm_irq_pending(0), 0x1_0000)

    def test_pending_load_leaves_an_edge_open_for_three_records(self):
        source = load_const(1, CREG + 0x1000) + "nop\n" + "lw r3, [r1+0]\n" * 4 + "trap 31\n"
        model = Model(source)
        lib = model.lib
        for _ in range(3):
            model.step()
        lib.mzm_irq_edges(0x1)
        for _ in range(5):
            lib.mzm_irq_edges(0x1)
        for _ in range(3):
            model.step()
            self.assertEqual(lib.mzm_loose_bits(3), 0x1_0000)
        model.step()
        self.assertEqual(lib.mzm_loose_bits(3), 0)
        self.assertEqual(model.reg(3), 0x1_0000)

    def test_core_reset_starts_inputs_from_zero(self):
        lib = self.start().lib
        lib.mzm_irq_edges(0x800)
        self.assertEqual(lib.mzm_irq_pending(0), 0x800_0000)
        lib.mzm_core_reset()
        self.assertEqual(lib.mzm_irq_pending(0), 0)
        lib.mzm_irq_edges(0x800)
        self.assertEqual(lib.mzm_irq_pending(0), 0x800_0000)

    def test_edge_racing_a_clear_is_unsure(self):
        lib = self.start("sw r2, [r1+0x000]").lib
        self.assertEqual(lib.mzm_irq_unsettled(), 1)
        lib.mzm_irq_edges(0x1)
        self.assertEqual(lib.mzm_irq_unsure(), 0x1_0000)
        self.assertEqual(lib.mzm_irq_legal(16), 0)
        lib.mzm_irq_settle()
        self.assertEqual(lib.mzm_irq_best(), -1)
        lib.mzm_irq(16)
        self.assertEqual(lib.mzm_irq_unsure(), 0)

    def test_edges_that_met_a_core_reset(self):
        lib = self.start().lib
        lib.mzm_irq_edges_unsure(0x1)
        self.assertEqual(lib.mzm_irq_legal(16), 0)
        self.assertEqual(lib.mzm_irq_best(), -1)
        lib.mzm_irq_edges(0x1)
        self.assertEqual(lib.mzm_irq_unsure(), 0)
        self.assertEqual(lib.mzm_irq_best(), 16)


class WatchpointTest(unittest.TestCase):
    def hit(self, control):
        model = Model(load_const(1, 0x0010_0040) + "sw r0, [r1+0]\ntrap 31\n")
        model.lib.mzm_dbg_set_watch(0, 0x0010_0040, 0xFFFF_FFFF, control)
        model.step()
        model.step()
        model.step()
        return model.lib.mzm_dbg_events()

    def test_halt_or_interrupt(self):
        self.assertEqual(self.hit(0x2), 2)
        self.assertEqual(self.hit(0x6), 4)
        self.assertEqual(self.hit(0x1), 0)


class MpuTest(unittest.TestCase):
    def region(self, model, set_, index, base, limit, perm):
        address = CREG + 0x2100 + 0x100 * set_ + 16 * index
        model.write32(address, base)
        model.write32(address + 4, limit)
        model.write32(address + 8, perm)

    def test_registers_and_active_set(self):
        model = Model("nop\n")
        self.region(model, 0, 3, 0x1234_5678, 0xFFFF_FFFF, 0xFFF)
        self.assertEqual(model.read(CREG + 0x2130, 4), 0)
        self.region(model, 1, 3, 0x1234_5678, 0xFFFF_FFFF, 0xFFF)
        self.assertEqual(model.read(CREG + 0x2230, 4), 0x1234_5660)
        self.assertEqual(model.read(CREG + 0x2234, 4), 0xFFFF_FFE0)
        self.assertEqual(model.read(CREG + 0x2238, 4), 0x177)
        model.lib.mzm_mpu_switch(1)
        self.assertEqual(model.read(CREG + 0x2000, 4), 1)

    def test_data_faults_highest_region_wins(self):
        source = load_const(1, DTCM + 0x100) + """
            lw r2, [r1+0]
            . | sw r2, [r1+0x40]
            . | lw r3, [r1+0x20] | sw r2, [r1+0x60]
            trap 31
        """
        model = Model(source)
        self.region(model, 1, 0, DTCM, DTCM + 0xFFE0, 0x107)
        self.region(model, 1, 5, DTCM + 0x140, DTCM + 0x140, 0x105)
        self.region(model, 1, 6, DTCM + 0x160, DTCM + 0x160, 0x100)
        model.lib.mzm_mpu_switch(1)
        self.assertEqual(model.run(stop_on_trap=True), "trap")
        self.assertEqual(model.records[-1]["CAUSE"], CAUSE["STORE_MPU"] | (1 << 5))
        self.assertEqual(model.records[-1]["FADDR"], DTCM + 0x140)

    def test_fetch_fault(self):
        model = Model("nop\nj 0x40\n.org 0x40\nnop\n")
        self.region(model, 1, 0, 0x40, 0x40, 0x103)
        model.lib.mzm_mpu_switch(1)
        model.step()
        model.step()
        status, record = model.step()
        self.assertEqual(status, 1)
        self.assertEqual((record["CAUSE"], record["FADDR"], record["LEN"]), (CAUSE["FETCH_MPU"], 0x40, 1))

    def test_reset_regions(self):
        model = Model("nop\n")
        self.assertEqual(model.read(CREG + 0x2104, 4), 0xFFFF_FFE0)
        self.assertEqual(model.read(CREG + 0x2208, 4), 0x177)
        self.assertEqual(model.read(CREG + 0x2218, 4), 0)

    def test_user_without_region_faults(self):
        source = "movi r2, 2\nmtc status, r2\nnop\n"
        model = Model(source)
        self.region(model, 1, 0, 0, 0, 0)
        model.lib.mzm_mpu_switch(1)
        self.assertEqual(model.run(stop_on_trap=True), "trap")
        self.assertEqual(model.records[-1]["CAUSE"], CAUSE["FETCH_MPU"])


class MailboxTest(unittest.TestCase):
    def test_core_view(self):
        source = load_const(1, CREG) + load_const(2, 0xDEAD_BEEF) + """
            lw r3, [r1+0x080]
            lw r4, [r1+0x044]
            movi r5, 0x5
            sw r5, [r1+0x044]
            sw r2, [r1+0x0C4]
            sw r5, [r1+0x048]
            lw r6, [r1+0x044] | lw r7, [r1+0x04C]
            lw r8, [r1+0x024]
            lw r9, [r1+0x028]
            trap 31
        """
        model = Model(source)
        model.write32(CREG + 0x080, 0x1234_5678)
        model.write32(CREG + 0x040, 0x0000_0007)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(3), 0x1234_5678)
        self.assertEqual(model.reg(4), 7)
        self.assertEqual(model.reg(6), 2)
        self.assertEqual(model.reg(7), 5)
        self.assertEqual(model.read(CREG + 0x0C4, 4), 0xDEAD_BEEF)
        self.assertEqual(model.reg(8), 2)
        self.assertEqual(model.reg(9), 0)
        model.write32(CREG + 0x04C, 0x1)
        self.assertEqual(model.read(CREG + 0x04C, 4), 4)

    def test_core_register_faults(self):
        cases = [("lw r3, [r1+0x000]", "LOAD_UNMAPPED", 0x000), ("lb r3, [r1+0x080]", "LOAD_UNMAPPED", 0x080),
                 ("sw r3, [r1+0x040]", "STORE_UNMAPPED", 0x040), ("ld r4, [r1+0x080]", "LOAD_UNMAPPED", 0x080),
                 ("lw r3, [r1+0x082]", "LOAD_MISALIGNED", 0x082), ("sw r3, [r1+0x100]", "STORE_UNMAPPED", 0x100)]
        for op, cause, offset in cases:
            model = Model(load_const(1, CREG) + op + "\n")
            self.assertEqual(model.run(stop_on_trap=True), "trap", op)
            self.assertEqual(model.records[-1]["CAUSE"], CAUSE[cause] | (1 << 5), op)
            self.assertEqual(model.records[-1]["FADDR"], CREG + offset, op)

    def test_user_register_access(self):
        source = load_const(1, CREG) + "movi r2, 2\nmtc status, r2\nnop\nlw r3, [r1+0x080]\n"
        model = Model(source)
        model.allow_user()
        self.assertEqual(model.run(stop_on_trap=True), "trap")
        self.assertEqual(model.records[-1]["CAUSE"], CAUSE["PRIVILEGE"] | (1 << 5))
        self.assertEqual(model.records[-1]["FADDR"], CREG + 0x80)
        source = load_const(1, CREG) + "movi r2, 2\nmtc status, r2\nnop\nlw r3, [r1+0x084] | lw r4, [r1+0x004]\n"
        model = Model(source)
        model.allow_user()
        self.assertEqual(model.run(stop_on_trap=True), "trap")
        self.assertEqual(model.records[-1]["CAUSE"], CAUSE["PRIVILEGE"] | (1 << 5))
        # A reserved offset is checked after privilege, so user mode sees PRIVILEGE
        source = load_const(1, CREG) + "movi r2, 2\nmtc status, r2\nnop\nlw r3, [r1+0x004]\n"
        model = Model(source)
        model.allow_user()
        self.assertEqual(model.run(stop_on_trap=True), "trap")
        self.assertEqual(model.records[-1]["CAUSE"], CAUSE["PRIVILEGE"] | (1 << 5))
        # The size is part of the target check, so it still comes first
        source = load_const(1, CREG) + "movi r2, 2\nmtc status, r2\nnop\nlh r3, [r1+0x080]\n"
        model = Model(source)
        model.allow_user()
        self.assertEqual(model.run(stop_on_trap=True), "trap")
        self.assertEqual(model.records[-1]["CAUSE"], CAUSE["LOAD_UNMAPPED"] | (1 << 5))


def expect_trap(test, model, cause, slot=0, faddr=None):
    test.assertEqual(model.run(stop_on_trap=True), "trap")
    record = model.records[-1]
    test.assertEqual(record["TRAP"], 1)
    test.assertEqual(record["CAUSE"], CAUSE[cause] | (slot << 5), f"cause 0x{record['CAUSE']:x}")
    if faddr is not None:
        test.assertEqual(record["FADDR"], faddr)
    for name in ("RD_WE", "IMM_WE", "ST_VALID", "AG_WE", "LOOP_WE"):
        test.assertEqual(sum(record[name]), 0, name)
    test.assertEqual(record["CR_WE"], 0)
    return record


ILLEGAL_BUNDLES = {
    "p in slot two": ".bundle {1,0} addi r1, r0, 1 | {1,1} addi r2, r0, 2",
    "three words without e": ".bundle {0,0} addi r1, r0, 1 | {0,0} addi r2, r0, 2 | {0,0} addi r3, r0, 3",
    "third word p": ".bundle {0,0} addi r1, r0, 1 | {0,0} addi r2, r0, 2 | {1,1} addi r3, r0, 3",
    "mul in slot two": ".bundle {0,0} addi r1, r0, 1 | {1,1} mul r2, r3, r4",
    "load in slot zero": ".bundle {0,1} lw r2, [r0+0]",
    "branch in slot one": ".bundle {1,1} beq r0, r0, 0",
    "sys in slot zero": ".bundle {0,1} isync",
    "major 30": ".bundle {0,1} 0x3C000000",
    "major 31": ".bundle {0,1} 0x3E000000",
    "alu fn 23": ".bundle {0,1} 0x02000017",
    "alu fn 37": ".bundle {0,1} 0x02000025",
    "alu fn 64": ".bundle {0,1} 0x02000040",
    "abs rb": ".bundle {0,1} 0x02000416",
    "movi ra": ".bundle {0,1} 0x10008000",
    "fz 2": ".bundle {0,1} 0x04002000",
    "fz 3": ".bundle {0,1} 0x04003000",
    "load fz 2": ".bundle {1,1} 0x22002000",
    "nop bits": ".bundle {0,1} 0x00000001",
    "mul fn 6": ".bundle {0,1} 0x12000006",
    "mul fn bit 3": ".bundle {0,1} 0x12000008",
    "dmac form 2": ".bundle {0,1} 0x14000080",
    "fsr low fn": ".bundle {0,1} 0x18000001",
    "fsri rb": ".bundle {0,1} 0x18000500",
    "cls fn": ".bundle {0,1} 0x18000201",
    "exts fn 6:5": ".bundle {0,1} 0x180002A0",
    "agm mop 6": ".bundle {1,1} 0x2E00C000",
    "agm mop 15": ".bundle {1,1} 0x2E01E000",
    "agm low bits": ".bundle {1,1} 0x2E000001",
    "lih bits": ".bundle {0,1} 0x30400000",
    "br cond 6": ".bundle {0,0} nop | {1,1} 0x33800000",
    "sys fn 13": ".bundle {0,0} nop | {1,1} 0x38006800",
    "ret with rd": ".bundle {0,0} nop | {1,1} 0x38101000",
    "trap with ra": ".bundle {0,0} nop | {1,1} 0x38082800",
    "mti high imm": ".bundle {0,0} nop | {1,1} 0x38005804",
    "mtc reserved cr": ".bundle {0,0} nop | {1,1} mtc 14, r1",
    "mtc cr 31": ".bundle {0,0} nop | {1,1} mtc 31, r1",
    "mfc reserved cr": ".bundle {0,0} nop | {1,1} mfc r1, 20",
    "mtc ilevel": ".bundle {0,0} nop | {1,1} mtc ilevel, r1",
    "loop register count bits": ".bundle {0,0} nop | {1,1} 0x3A002001",
    "loop zero length": ".bundle {0,0} nop | {1,1} 0x3A800000",
    "mulw odd": ".bundle {0,1} mulw r3, r1, r2",
    "dmac odd pair": ".bundle {0,1} dmac r1, r5, r2, 0",
    "fsr odd pair": ".bundle {0,1} fsr r1, r3, r2",
    "fsli odd pair": ".bundle {0,1} fsli r1, r3, 4",
    "ld odd": ".bundle {1,1} ld r3, [r0+0]",
    "sd odd": ".bundle {1,1} sd r1, [r0+0]",
    "agm ld odd": ".bundle {1,1} ld r5, ag0",
    "agm sd odd": ".bundle {1,1} sd r7, ag0",
    "same register": ".bundle {0,0} addi r1, r0, 1 | {0,1} addi r1, r0, 2",
    "pair overlap": ".bundle {0,0} mulw r2, r0, r0 | {0,1} addi r3, r0, 2",
    "load pair overlap": ".bundle {0,0} addi r9, r0, 1 | {1,1} ld r8, [r0+0]",
    "call r31": ".bundle {0,0} addi r31, r0, 1 | {1,1} call 0",
    "callr r31": ".bundle {0,0} addi r31, r0, 1 | {1,1} callr r2",
    "mfc same": ".bundle {0,0} addi r4, r0, 1 | {1,1} mfc r4, status",
    "two lih": ".bundle {0,0} lih i0, 1 | {0,1} lih i0, 2",
    "lih and mti": ".bundle {0,0} lih i1, 1 | {1,1} mti i1, r2",
    "same ag": ".bundle {1,0} lw r1, ag0 | {0,1} lw r2, ag0",
    "mtc ag of access": ".bundle {1,0} lw r1, ag2 | {0,1} mtc ag2.idx, r3",
    "mtc ag base of access": ".bundle {1,0} sw r1, ag4 | {0,1} mtc ag4.base, r3",
    "extract past 32": ".bundle {0,1} exts r1, r2, 30, 3",
    "insert past 32": ".bundle {0,1} ins r1, r2, 1, 32",
    "loop zero body": ".bundle {0,0} nop | {1,1} loop0 3, next\nnext:",
}


class IllegalBundleTest(unittest.TestCase):
    def test_rules(self):
        for name, bundle in ILLEGAL_BUNDLES.items():
            with self.subTest(rule=name):
                source = "movi r1, 1\n" + bundle + "\n"
                model = Model(source, raw=True)
                record = expect_trap(self, model, "ILLEGAL", 0, faddr=4)
                self.assertEqual(model.cr("epc"), 4)
                self.assertEqual(record["NEXT_PC"], 0x400)

    def test_legal_neighbours(self):
        # near misses of the rules above that must commit
        bundles = [
            ".bundle {0,0} addi r1, r0, 1 | {1,1} addi r2, r0, 2",
            ".bundle {1,0} addi r1, r0, 1 | {0,1} addi r2, r0, 2",
            ".bundle {0,0} mulw r2, r0, r0 | {0,1} addi r4, r0, 2",
            ".bundle {1,0} lw r1, ag0 | {0,1} lw r2, ag1",
            ".bundle {1,0} lw r1, ag2 | {0,1} mtc ag3.idx, r3",
            ".bundle {1,0} lw r1, ag2 | {0,1} mtc agbrev, r0",
            ".bundle {0,1} exts r1, r2, 31, 1",
            ".bundle {0,1} lih i0, 1",
            ".bundle {1,1} lih i0, 1",
            ".bundle {0,0} lih i0, 1 | {0,0} lih i1, 1 | {0,1} lih i2, 1",
            ".bundle {0,0} addi r31, r0, 1 | {1,1} j 0x10",
            ".bundle {0,1} 0x02000063",
        ]
        for bundle in bundles:
            with self.subTest(bundle=bundle):
                model = Model(load_const(5, DTCM) + "mtc ag0.base, r5\nmtc ag1.base, r5\nmtc ag2.base, r5\n"
                              + bundle + "\n", raw=True)
                for _ in range(5):
                    status, _ = model.step()
                    self.assertEqual(status, 0)
                status, record = model.step()
                self.assertEqual(status, 0, f"cause 0x{record['CAUSE']:x}")

    def test_illegal_writes_nothing(self):
        source = "movi r1, 1\n.bundle {0,0} addi r2, r0, 5 | {0,0} lih i0, 7 | {1,1} sw r1, [r0+0]\n"
        model = Model(source, raw=True)
        expect_trap(self, model, "ILLEGAL", 0, faddr=4)
        self.assertEqual(model.reg(2), 0)
        self.assertEqual(model.imm(0), 0)


class TrapPriorityTest(unittest.TestCase):
    def test_fetch_before_illegal(self):
        source = ".org 0x7FFC\n.bundle {0,0} 0x3C000000\n.org 0x8000\n.bundle {0,1} nop\n.entry 0x7FFC\n"
        model = Model(source, raw=True, regions={0: 2, 1: 0})
        record = expect_trap(self, model, "FETCH_REGION", 0, faddr=0x8000)
        self.assertEqual(record["LEN"], 2)
        self.assertEqual(model.cr("epc"), 0x7FFC)

    def test_words_after_end_are_not_fetched(self):
        source = ".org 0x7FF8\naddi r1, r0, 1\nmovi r2, 2\n.entry 0x7FF8\n"
        model = Model(source, regions={0: 2, 1: 1})
        self.assertEqual(model.step()[0], 0)
        self.assertEqual(model.step()[0], 0)
        expect_trap(self, model, "FETCH_REGION", 0, faddr=0x8000)

    def test_region_states(self):
        for state in (0, 1):
            model = Model("nop\n", regions={0: state})
            expect_trap(self, model, "FETCH_REGION", 0, faddr=0)

    def test_fetch_unmapped_and_dram(self):
        source = load_const(1, DTCM) + "jr r1\n"
        model = Model(source)
        expect_trap(self, model, "FETCH_UNMAPPED", 0, faddr=DTCM)
        source = load_const(1, DRAM + 0x100) + "jr r1\n.org 0x80000100\nmovi r2, 2\ntrap 31\n"
        model = Model(source)
        self.assertEqual(model.run(), "end")
        self.assertEqual(model.reg(2), 2)
        model = Model(load_const(1, 0x20000) + "jr r1\n")
        expect_trap(self, model, "FETCH_UNMAPPED", 0, faddr=0x20000)

    def test_region_four(self):
        source = load_const(1, 0x20000) + "jr r1\n.org 0x20000\nmovi r2, 2\ntrap 31\n.ways 1\n"
        model = Model(source)
        self.assertEqual(model.run(), "end")
        model = Model(source, regions={4: 1})
        expect_trap(self, model, "FETCH_REGION", 0, faddr=0x20000)

    def test_illegal_before_operation_causes(self):
        source = ".bundle {0,0} 0x3C000000 | {0,1} lw r1, [r0+1]"
        model = Model(source, raw=True)
        expect_trap(self, model, "ILLEGAL", 0, faddr=0)

    def test_lowest_slot_wins(self):
        model = Model("lw r1, [r0+2] | trap 4\n")
        expect_trap(self, model, "LOAD_MISALIGNED", 1, faddr=2)
        model = Model(load_const(3, DTCM) + "lw r1, [r0+0x400] | lw r2, [r3+1]\n")
        expect_trap(self, model, "LOAD_UNMAPPED", 1, faddr=0x400)
        model = Model(load_const(3, DTCM) + "lw r1, [r3+0] | sw r2, [r3+2]\n")
        expect_trap(self, model, "STORE_MISALIGNED", 2, faddr=DTCM + 2)
        model = Model(load_const(3, DTCM) + "lw r1, [r3+0] | bkpt\n")
        expect_trap(self, model, "BREAKPOINT", 2, faddr=8)

    def test_misaligned_before_target(self):
        model = Model(load_const(3, 0x0030_0000) + "sh r1, [r3+1]\n")
        expect_trap(self, model, "STORE_MISALIGNED", 1, faddr=0x0030_0001)
        model = Model(load_const(3, 0x0030_0000) + "sh r1, [r3+2]\n")
        expect_trap(self, model, "STORE_UNMAPPED", 1, faddr=0x0030_0002)
        model = Model("sw r1, [r0+0x10]\n")
        expect_trap(self, model, "STORE_UNMAPPED", 1, faddr=0x10)

    def test_trap_in_handler_overwrites(self):
        source = "lw r1, [r0+1]\n.org 0x400\ntrap 9\n"
        model = Model(source)
        expect_trap(self, model, "LOAD_MISALIGNED", 1, faddr=1)
        self.assertEqual(model.run(stop_on_trap=True), "trap")
        self.assertEqual(model.records[-1]["FADDR"], 0x400)
        self.assertEqual(model.cr("cause"), 14 | (2 << 5) | (9 << 8))
        self.assertEqual(model.cr("epc"), 0x408)


if __name__ == "__main__":
    unittest.main()
