import os
import random
import subprocess
import sys
import tempfile
import unittest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

import mzasm  # noqa: E402

E = 1 << 30
P = 1 << 31


def words_of(source, raw=False, base=0):
    lines, _ = mzasm.assemble_text(source, raw=raw)
    words = {}
    for line in lines:
        parts = line.split()
        if len(parts) == 2 and parts[0] not in ("boot", "live", "sealed", "ways"):
            words[int(parts[0], 16)] = int(parts[1], 16)
    return [words[a] for a in sorted(words) if a >= base]


def r_word(major, rd, ra, rb, fn):
    return (major << 25) | (rd << 20) | (ra << 15) | (rb << 10) | fn


def i_word(major, rd, ra, fz, imm12):
    return (major << 25) | (rd << 20) | (ra << 15) | (fz << 12) | (imm12 & 0xFFF)


class PlacementTest(unittest.TestCase):
    def pe(self, source):
        return [(w >> 31, (w >> 30) & 1) for w in words_of(source)]

    def test_examples_of_the_bundle_table(self):
        self.assertEqual(self.pe("add r1, r2, r3"), [(0, 1)])
        self.assertEqual(self.pe(". | add r1, r2, r3"), [(1, 1)])
        self.assertEqual(self.pe("add r1, r2, r3 | . | add r4, r5, r6"), [(0, 0), (1, 1)])
        self.assertEqual(self.pe(". | add r1, r2, r3 | add r4, r5, r6"), [(1, 0), (0, 1)])
        self.assertEqual(self.pe("add r1, r2, r3 | add r4, r5, r6 | add r7, r8, r9"), [(0, 0), (0, 0), (0, 1)])

    def test_units_choose_slots(self):
        self.assertEqual(self.pe("lw r1, [r2+0]"), [(1, 1)])
        self.assertEqual(self.pe("j 0"), [(0, 0), (1, 1)])
        self.assertEqual(words_of("j 0")[0], 0)
        self.assertEqual(self.pe("add r1, r2, r3 | j 0"), [(0, 0), (1, 1)])
        self.assertEqual(self.pe("lw r1, [r2+0] | j 0"), [(1, 0), (0, 1)])
        self.assertEqual(self.pe("mul r1, r2, r3 | lw r4, [r2+0] | trap 1"), [(0, 0), (0, 0), (0, 1)])
        self.assertEqual(self.pe("lw r1, [r2+0] | lw r4, [r2+4]"), [(1, 0), (0, 1)])
        self.assertEqual(self.pe("nop | nop | j 0"), [(0, 0), (0, 0), (0, 1)])
        self.assertEqual(self.pe("lih i0, 1 | lih i1, 2 | lih i2, 3"), [(0, 0), (0, 0), (0, 1)])
        self.assertEqual(self.pe("mfc r1, status"), [(0, 0), (1, 1)])


class EncodingTest(unittest.TestCase):
    def one(self, text):
        return words_of(text)[-1] & 0x3FFF_FFFF

    def test_alu_and_immediates(self):
        self.assertEqual(self.one("add r3, r1, r2"), r_word(1, 3, 1, 2, 0))
        self.assertEqual(self.one("shb r3, r1, r2"), r_word(1, 3, 1, 2, 21))
        self.assertEqual(self.one("abs r3, r1"), r_word(1, 3, 1, 0, 22))
        self.assertEqual(self.one("srai r3, r1, 7"), r_word(1, 3, 1, 7, 34))
        self.assertEqual(self.one("shbi r3, r1, 5"), r_word(1, 3, 1, 5, 35))
        self.assertEqual(self.one("shbi r3, r1, -1"), r_word(1, 3, 1, 31, 99))
        self.assertEqual(self.one("shbi r3, r1, -32"), r_word(1, 3, 1, 0, 99))
        self.assertEqual(self.one("sat r3, r1, 16"), r_word(1, 3, 1, 15, 36))
        self.assertEqual(self.one("addi r4, r5, -1"), i_word(2, 4, 5, 0, 0xFFF))
        self.assertEqual(self.one("sltiu r4, r5, zx:0xABC"), i_word(7, 4, 5, 1, 0xABC))
        self.assertEqual(self.one("movi r2, i0:0x040"), i_word(8, 2, 0, 4, 0x040))
        self.assertEqual(self.one("ori r2, r2, i3:lo(0x12345678)"), i_word(4, 2, 2, 7, 0x678))
        self.assertEqual(self.one("lih i2, hi(0x12345678)"), (24 << 25) | (2 << 20) | 0x12345)

    def test_multiply_and_shifts(self):
        self.assertEqual(self.one("mulq r1, r2, r3"), r_word(9, 1, 2, 3, 3))
        self.assertEqual(self.one("mulwu r6, r2, r3"), r_word(9, 6, 2, 3, 5))
        self.assertEqual(self.one("dmac r8, r4, r6, 15"), r_word(10, 8, 4, 6, 15))
        self.assertEqual(self.one("dmacs r8, r4, r6, 63"), r_word(10, 8, 4, 6, 64 + 63))
        self.assertEqual(self.one("dmul r1, r2, r3, r4, 31"), (11 << 25) | (1 << 20) | (2 << 15) | (3 << 10) | (4 << 5) | 31)
        self.assertEqual(self.one("fsl r1, r2, r3"), r_word(12, 1, 2, 3, 1 << 7))
        self.assertEqual(self.one("fsri r1, r2, 9"), r_word(12, 1, 2, 0, (2 << 7) | 9))
        self.assertEqual(self.one("cls r1, r2"), r_word(12, 1, 2, 0, 4 << 7))
        self.assertEqual(self.one("exts r1, r2, 4, 8"), r_word(12, 1, 2, 4, (5 << 7) | 7))
        self.assertEqual(self.one("ins r1, r2, 0, 32"), r_word(12, 1, 2, 0, (7 << 7) | 31))

    def test_memory(self):
        self.assertEqual(self.one("lw r1, [r2+8]"), i_word(17, 1, 2, 0, 8))
        self.assertEqual(self.one("lw r1, [r2]"), i_word(17, 1, 2, 0, 0))
        self.assertEqual(self.one("lh r1, [r2-2]"), i_word(15, 1, 2, 0, 0xFFE))
        self.assertEqual(self.one("sd r4, [r2+i1:0x010]"), i_word(22, 4, 2, 5, 0x010))
        self.assertEqual(self.one("ld r4, ag0"), (23 << 25) | (4 << 20) | (0 << 17) | (5 << 13))
        self.assertEqual(self.one("sb r9, ag7"), (23 << 25) | (9 << 20) | (7 << 17) | (8 << 13))
        self.assertEqual(self.one("lhu r9, ag3"), (23 << 25) | (9 << 20) | (3 << 17) | (3 << 13))

    def test_control(self):
        source = "start: nop\nnop\nbltu r1, r2, start\n"
        self.assertEqual(words_of(source)[-1] & 0x3FFF_FFFF, (25 << 25) | (4 << 22) | (1 << 17) | (2 << 12) | 0xFFE)
        self.assertEqual(words_of("br.ge r3, r4, next\nnext: nop")[1] & 0x3FFF_FFFF,
                         (25 << 25) | (3 << 22) | (3 << 17) | (4 << 12) | 2)
        self.assertEqual(self.one(".org 0x100\nj 0x80"), (26 << 25) | ((-0x20) & 0x1FF_FFFF))
        self.assertEqual(self.one("call 0x4000"), (27 << 25) | 0x1000)
        self.assertEqual(self.one("jr r7"), (28 << 25) | (7 << 15))
        self.assertEqual(self.one("callr r7"), (28 << 25) | (7 << 15) | (1 << 11))
        self.assertEqual(self.one("ret"), (28 << 25) | (2 << 11))
        self.assertEqual(self.one("trap 31"), (28 << 25) | (5 << 11) | 31)
        self.assertEqual(self.one("mtc ag1.idx, r3"), (28 << 25) | (3 << 15) | (9 << 11) | (39 << 5))
        self.assertEqual(self.one("mfc r3, ilevel"), (28 << 25) | (3 << 20) | (10 << 11) | (13 << 5))
        self.assertEqual(self.one("mti i2, r5"), (28 << 25) | (5 << 15) | (11 << 11) | 2)
        self.assertEqual(self.one("mfi r5, i3"), (28 << 25) | (5 << 20) | (12 << 11) | 3)
        loop = words_of("loop0 10, end\nnop\nnop\nend: nop")[1] & 0x3FFF_FFFF
        self.assertEqual(loop, (29 << 25) | (1 << 23) | (10 << 13) | 2)
        loop = words_of("loop1 r9, end\nnop\nend: nop")[1] & 0x3FFF_FFFF
        self.assertEqual(loop, (29 << 25) | (1 << 24) | (9 << 18) | 1)


class ErrorTest(unittest.TestCase):
    def fails(self, source, line, raw=False):
        with self.assertRaises(mzasm.AsmError) as context:
            mzasm.assemble_text(source, raw=raw)
        self.assertTrue(str(context.exception).startswith(f"line {line}:"), str(context.exception))

    def test_operand_ranges(self):
        for op in ("addi r1, r2, 2048", "addi r1, r2, -2049", "movi r1, zx:0x1000", "movi r1, i0:-1",
                   "slli r1, r2, 32", "shbi r1, r2, 32", "shbi r1, r2, -33", "sat r1, r2, 0", "sat r1, r2, 33",
                   "dmac r1, r2, r3, 64", "dmul r1, r2, r3, r4, 32", "lih i0, 0x100000", "lih i4, 0",
                   "trap 32", "loop0 1024, 8", "fsri r1, r2, 32", "exts r1, r2, 32, 1", "exts r1, r2, 0, 0",
                   "lw r1, [r2+4096]", "add r1, r2, r32", "mtc 64, r1", "lw r1, ag8"):
            with self.subTest(op=op):
                self.fails(f"nop\n{op}\n", 2)

    def test_far_targets(self):
        self.fails("beq r1, r2, far\n.org 0x4000\nfar: nop\n", 1)
        self.fails("j 2\n", 1)
        self.fails("loop0 4, start\nstart: nop\n", 1)

    def test_odd_pairs_and_fields(self):
        for op in ("mulw r3, r1, r2", "mulwu r1, r1, r2", "dmac r1, r5, r2, 0", "fsr r1, r3, r2",
                   "fsli r1, r1, 2", "ld r1, [r0+0]", "sd r5, [r0+0]", "ld r3, ag1", "exts r1, r2, 30, 3",
                   "ins r1, r2, 1, 32"):
            with self.subTest(op=op):
                self.fails(f"nop\nnop\n{op}\n", 3)

    def test_slot_overflow(self):
        for bundle in ("lw r1, [r0+0] | lw r2, [r0+4] | lw r3, [r0+8]", "j 0 | add r1, r2, r3",
                       "mul r1, r2, r3 | mul r4, r5, r6 | mul r7, r8, r9", "add r1, r2, r3 | lw r4, [r0+0] | . | nop",
                       "nop | nop | nop | nop", "trap 1 | trap 2", ". | . | . | nop"):
            with self.subTest(bundle=bundle):
                self.fails(f"\n{bundle}\n", 2)

    def test_duplicate_writes(self):
        for bundle in ("add r1, r2, r3 | add r1, r4, r5", "mulw r2, r0, r0 | add r3, r4, r5",
                       "add r31, r0, r0 | call 0", "movi r31, 1 | callr r2", "lih i0, 1 | lih i0, 2",
                       "lih i1, 1 | mti i1, r2", "lw r1, ag0 | lw r2, ag0", "lw r1, ag2 | mtc ag2.strd, r3",
                       "ld r4, [r0+0] | lw r5, [r0+8]", "add r6, r0, r0 | mfc r6, status"):
            with self.subTest(bundle=bundle):
                self.fails(f"nop\n\n{bundle}\n", 3)

    def test_other_errors(self):
        self.fails("nop\n.bundle {0,1} nop\n", 2)
        self.fails("nop\nfoo r1\n", 2)
        self.fails("j nowhere\n", 1)
        self.fails("a: nop\na: nop\n", 2)
        self.fails("nop\n.org 0\nnop\n", 3)
        self.fails(".section dtcm\n.byte 1\n.word 2\n", 3)
        self.fails(".bundle {2,0} nop\n", 1, raw=True)
        self.fails(".bundle {0,1} 0x40000000\n", 1, raw=True)
        self.fails("add r1, r2\n", 1)
        self.fails(".section rom\n", 1)

    def test_raw_allows_what_the_checks_refuse(self):
        words = words_of(".bundle {1,0} mulw r3, r1, r2 | {1,1} add r3, r0, r0\n", raw=True)
        self.assertEqual(words, [P | r_word(9, 3, 1, 2, 4), P | E | r_word(1, 3, 0, 0, 0)])
        words = words_of(".bundle {0,0} 0x3C000000 | {0,0} nop | {0,0} exts r1, r2, 31, 2\n", raw=True)
        self.assertEqual(words, [0x3C00_0000, 0, r_word(12, 1, 2, 31, (5 << 7) | 1)])


class DirectiveTest(unittest.TestCase):
    def test_image_layout(self):
        source = """
            .equ COUNT, 3
            .equ BASE 0x100000
            .entry start
            .org 0x40
        start:
            movi r1, COUNT * 2
            trap 31
            .section dtcm
            .align 8
        table:
            .word table, -1
            .half 0x1234, -2
            .byte 1, 2, 3
            .align 4
            .word BASE + 4
            .section dram
            .space 8
            .word 7
        """
        lines, asm = mzasm.assemble_text(source)
        self.assertEqual(lines[0], "boot 00000040")
        self.assertIn("live 0", lines)
        body = dict(line.split() for line in lines if len(line.split()[0]) == 8)
        self.assertEqual(body["00000040"], f"{E | i_word(8, 1, 0, 0, 6):08x}")
        self.assertEqual(body["00100000"], "00100000")
        self.assertEqual(body["00100004"], "ffffffff")
        self.assertEqual(body["00100008"], "fffe1234")
        self.assertEqual(body["0010000c"], "00030201")
        self.assertEqual(body["00100010"], "00100004")
        self.assertEqual(body["80000008"], "00000007")
        self.assertEqual(asm.symbols["table"], 0x100000)

    def test_region_directives(self):
        lines, _ = mzasm.assemble_text(".ways 2\n.region 1 sealed\n.region 0 loading\n.org 0x20000\nnop\n")
        self.assertIn("ways 2", lines)
        self.assertIn("sealed 1", lines)
        self.assertIn("live 4", lines)
        self.assertNotIn("live 0", lines)

    def test_labels_and_comments(self):
        words = words_of("a: b: add r1, r2, r3 ; comment | x\n# whole line\nc: j a # back\n")
        self.assertEqual(len(words), 3)
        self.assertEqual(words[2] & 0x1FF_FFFF, (-1) & 0x1FF_FFFF)


ROUND_TRIP_SOURCE = """
    lih   i0, 0x00100
    movi  r2, i0:0x040 | movi r3, 0
top:
    dmac  r8, r4, r6, 15 | dmacs r9, r4, r6, 40 | ld r4, ag0
    dmul r1, r2, r3, r4, 5 | mulwu r10, r11, r12 | sw r1, [r2+-8]
    fsr r1, r2, r3 | fsli r4, r6, 31 | lbu r7, [r2+zx:0xFFF]
    . | exts r1, r2, 3, 4 | sd r2, ag5
    cls r1, r2 | extu r3, r4, 0, 32 | movi r5, 1
    ins r5, r6, 31, 1
    shbi r1, r2, -32 | sat r3, r4, 1 | abs r5, r6
    andn r1, r2, r3 | subs r4, r5, r6 | sgeu r7, r8, r9
    slti r1, r2, -2048 | xori r3, r4, i3:0x001 | lih i1, 0xFFFFF
    mfc r1, ag7.strd
    mtc agbrev, r1
    add r1, r1, r1 | mti i3, r2
    mfi r9, i0
    loop0 r5, endl
    lw r1, ag1 | sh r2, ag2
endl:
    loop1 1023, endl2
    nop | nop | bgeu r1, r2, top
endl2:
    call top
    callr r3
    jr r4 | . | . 
    ret
    reti
    rte
    isync
    wfi
    bkpt
    trap 0
    j top
"""


class RoundTripTest(unittest.TestCase):
    def round_trip(self, source, raw=False):
        with tempfile.TemporaryDirectory() as work:
            image = os.path.join(work, "a.img")
            lines, _ = mzasm.assemble_text(source, raw=raw)
            with open(image, "w") as f:
                f.write("\n".join(lines) + "\n")
            text = "\n".join(mzasm.disassemble_image(image)) + "\n"
            again, _ = mzasm.assemble_text(text, raw=True)
            self.assertEqual(lines, again, text)
            return text

    def test_source(self):
        text = self.round_trip(ROUND_TRIP_SOURCE.replace("jr r4 | . | . ", "jr r4"))
        self.assertIn("dmacs r9, r4, r6, 40", text)
        self.assertIn("mtc agbrev, r1", text)

    def test_random_words(self):
        generator = random.Random(3)
        lines = []
        address = 0
        for _ in range(400):
            count = generator.randint(1, 3)
            lines.append(f".org 0x{address:x}")
            items = []
            for i in range(count):
                major = generator.randrange(32)
                body = (major << 25) | generator.getrandbits(25)
                if generator.random() < 0.5:
                    body &= ~0x1F_FFFF  # keep more words decodable
                items.append(f"{{{generator.randint(0, 1)},{int(i == count - 1)}}} 0x{body:08x}")
            lines.append(".bundle " + " | ".join(items))
            address += 4 * count
        self.round_trip("\n".join(lines) + "\n", raw=True)


class CommandLineTest(unittest.TestCase):
    def test_assemble_and_run(self):
        build = os.environ.get("MZ_MODEL_BUILD", os.path.join(tempfile.gettempdir(), "mz_model_build"))
        os.makedirs(build, exist_ok=True)
        model_dir = os.path.join(os.path.dirname(os.path.dirname(HERE)), "model")
        runner = os.path.join(build, "mzsim_asmtest")
        subprocess.run(["cc", "-O2", "-std=c11", "-Wall", "-Wextra", "-Werror", "-o", runner,
                        os.path.join(model_dir, "mzsim.c"), os.path.join(model_dir, "mz_model.c")], check=True)
        source = """
            lih i1, hi(0x100000)
            movi r1, 0 | movi r2, 5 | movi r3, i1:0
            loop0 r2, done
            addi r1, r1, 7
        done:
            sw r1, [r3+4]
            trap 31
        """
        with tempfile.TemporaryDirectory() as work:
            src, image = os.path.join(work, "t.s"), os.path.join(work, "t.img")
            with open(src, "w") as f:
                f.write(source)
            result = subprocess.run([sys.executable, os.path.join(os.path.dirname(HERE), "mzasm.py"), src, "-o", image])
            self.assertEqual(result.returncode, 0)
            result = subprocess.run([runner, image, "--dump-dtcm", "0x100000", "8"], capture_output=True, text=True)
            self.assertEqual(result.returncode, 0, result.stdout + result.stderr)
            out = result.stdout.splitlines()
            self.assertIn("stop end", out)
            self.assertIn("r1 0x00000023", out)
            self.assertIn("mem 0x00100004 0x00000023", out)
            self.assertIn("cause 0x00001f4e", out)
            result = subprocess.run([runner, image, "--max-bundles", "3"], capture_output=True, text=True)
            self.assertEqual(result.returncode, 1)
            self.assertIn("stop limit", result.stdout.splitlines())
            with open(src, "w") as f:
                f.write("nop\naddi r1, r2, 5000\n")
            result = subprocess.run([sys.executable, os.path.join(os.path.dirname(HERE), "mzasm.py"), src, "-o", image],
                                    capture_output=True, text=True)
            self.assertEqual(result.returncode, 1)
            self.assertIn("line 2:", result.stderr)


if __name__ == "__main__":
    unittest.main()
