import random
import unittest

from modelharness import CAUSE, Model, mzasm

REGS = ["r0", "r1", "r2", "r3", "r4", "r5", "r30", "r31"]
TEMPLATES = [
    "add {r}, {r}, {r}", "shb {r}, {r}, {r}", "abs {r}, {r}", "srai {r}, {r}, {u5}", "shbi {r}, {r}, {s6}",
    "sat {r}, {r}, {bits}", "addi {r}, {r}, {k}", "movi {r}, {k}", "lih {i}, {u20}", "mul {r}, {r}, {r}",
    "mulw {r}, {r}, {r}", "dmac {r}, {r}, {r}, {sh}", "dmacs {r}, {r}, {r}, {sh}", "dmul {r}, {r}, {r}, {r}, {u5}",
    "fsr {r}, {r}, {r}", "fsli {r}, {r}, {u5}", "cls {r}, {r}", "exts {r}, {r}, {u5}, {len}",
    "ins {r}, {r}, {u5}, {len}", "lw {r}, [{r}+{k}]", "ld {r}, [{r}+{k}]", "sd {r}, [{r}+{k}]",
    "sb {r}, [{r}+{k}]", "lw {r}, {ag}", "ld {r}, {ag}", "sw {r}, {ag}", "sd {r}, {ag}", "beq {r}, {r}, 0x40",
    "j 0x40", "call 0x40", "jr {r}", "callr {r}", "ret", "isync", "trap {u5}", "bkpt", "mtc {cr}, {r}",
    "mfc {r}, {cr}", "mti {i}, {r}", "mfi {r}, {i}", "loop0 {r}, 0x{end:x}", "loop1 {count}, 0x{end:x}", "nop",
]
XU = {"mul", "mulw", "dmac", "dmacs", "dmul", "fsr", "fsli", "cls", "exts", "ins"}
PAIR_RD = {"mulw", "mulwu", "ld", "sd"}
PAIR_RA = {"dmac", "dmacs", "fsr", "fsl", "fsri", "fsli"}


def random_op(generator):
    template = generator.choice(TEMPLATES)
    fields = {
        "u5": generator.randrange(32), "s6": generator.randrange(-32, 32), "bits": generator.randint(1, 32),
        "k": generator.randrange(-2048, 2048), "u20": generator.randrange(1 << 20), "sh": generator.randrange(64),
        "len": generator.randint(1, 32), "i": f"i{generator.randrange(4)}", "ag": f"ag{generator.randrange(3)}",
        "cr": str(generator.choice([0, 1, 5, 6, 8, 11, 12, 13, 13, 14, 20, 31, 32, 35, 39, 43, 63])),
        "count": generator.randrange(1024), "end": generator.choice([0x10, 0x14, 0x200]),
    }
    text = template
    while "{r}" in text:
        text = text.replace("{r}", generator.choice(REGS), 1)
    return text.format(**fields)


def random_word(generator):
    if generator.random() < 0.7:
        name, rest = mzasm.split_op(random_op(generator))
        return mzasm.Encoder({}, 0, 0x10, raw=True).encode(name, rest)
    body = (generator.randrange(32) << 25) | generator.getrandbits(25)
    if generator.random() < 0.6:
        body &= ~generator.choice([0x3FF, 0x7C00, 0x1F_FFFF, 0x1FFF, 0xF8000])
    return body


def predict_illegal(words):
    """Independent legality check of a bundle at address 0, from the rules of the instruction set."""
    if not (words[-1] >> 30) & 1:
        return True
    counter, slots = 0, []
    for w in words:
        counter += w >> 31
        if counter > 2:
            return True
        slots.append((counter, w & 0x3FFF_FFFF))
        counter += 1
    fall = 4 * len(words)
    for slot, w in slots:
        text = mzasm.disassemble_word(w, 0, fall)
        if text is None:
            return True
        name = text.split()[0]
        if not (mzasm.mnemonic_slots(name) >> slot) & 1:
            return True
        rd, ra = (w >> 20) & 31, (w >> 15) & 31
        agm = (w >> 25) == 23
        if name in PAIR_RD and rd & 1:
            return True
        if name in PAIR_RA and ra & 1 and not agm:
            return True
        if name in ("exts", "extu", "ins") and ((w >> 10) & 31) + (w & 31) + 1 > 32:
            return True
        if name in ("loop0", "loop1") and w & 0x1FFF == 0:
            return True
        if name in ("mtc", "mfc"):
            cr = (w >> 5) & 63
            if 14 <= cr < 32 or (name == "mtc" and cr == 13):
                return True
    try:
        mzasm.check_bundle([w for _, w in slots])
    except mzasm.AsmError:
        return True
    return False


class LegalityTest(unittest.TestCase):
    def test_random_bundles_against_rules(self):
        generator = random.Random(11)
        counts = {True: 0, False: 0}
        for trial in range(4000):
            count = generator.randint(1, 3)
            words = []
            for i in range(count):
                p = int(generator.random() < 0.3)
                e = int(i == count - 1 and generator.random() < 0.97)
                words.append((p << 31) | (e << 30) | random_word(generator))
            expected = predict_illegal(words)
            model = Model(None, words={4 * i: w for i, w in enumerate(words)})
            status, record = model.step()
            illegal = status == 1 and record["CAUSE"] == CAUSE["ILLEGAL"]
            self.assertEqual(illegal, expected, f"trial {trial}: " + " ".join(f"{w:08x}" for w in words))
            counts[expected] += 1
        # both outcomes must be well represented for the comparison to mean anything
        self.assertGreater(counts[True], 600)
        self.assertGreater(counts[False], 600)


if __name__ == "__main__":
    unittest.main()
