#!/usr/bin/env python3
import argparse
import ast
import re
import sys

# ADDRESS MAP
SECTION_BASE = {"itcm": 0x0000_0000, "dtcm": 0x0010_0000, "dram": 0x8000_0000}
ITCM_FIXED_SIZE = 0x2_0000
ITCM_REGION_SIZE = 0x8000
ITCM_WAY_SIZE = 0x2000

# SLOT UNITS
SLOTS_ANY = 0b111
SLOTS_XU = 0b011
SLOTS_MEM = 0b110
SLOTS_CTL = 0b100

# OPCODE TABLES
ALU3 = {
    "add": 0, "sub": 1, "and": 2, "or": 3, "xor": 4, "andn": 5, "sll": 6, "srl": 7,
    "sra": 8, "min": 9, "max": 10, "minu": 11, "maxu": 12, "adds": 13, "subs": 14,
    "seq": 15, "sne": 16, "slt": 17, "sltu": 18, "sge": 19, "sgeu": 20, "shb": 21,
}
ALU_SHIFT_IMM = {"slli": 32, "srli": 33, "srai": 34}
IMM_OPS = {"addi": 2, "andi": 3, "ori": 4, "xori": 5, "slti": 6, "sltiu": 7}
MUL_OPS = {"mul": 0, "mulh": 1, "mulhu": 2, "mulq": 3, "mulw": 4, "mulwu": 5}
LOADS = {"lb": (13, 0), "lbu": (14, 1), "lh": (15, 2), "lhu": (16, 3), "lw": (17, 4), "ld": (18, 5)}
STORES = {"sb": (19, 8), "sh": (20, 9), "sw": (21, 10), "sd": (22, 11)}
BR_CONDS = {"eq": 0, "ne": 1, "lt": 2, "ge": 3, "ltu": 4, "geu": 5}
XSH_FIELD = {"exts": 5, "extu": 6, "ins": 7}
SYS_PLAIN = {"ret": 2, "reti": 3, "rte": 4, "isync": 6, "wfi": 7, "bkpt": 8}
CR_NAMES = {
    "status": 0, "epc": 1, "cause": 2, "faddr": 3, "tstatus": 4, "vbase": 5,
    "ls0": 6, "le0": 7, "lc0": 8, "ls1": 9, "le1": 10, "lc1": 11, "agbrev": 12, "ilevel": 13,
}
for _g in range(8):
    for _i, _f in enumerate(("base", "len", "strd", "idx")):
        CR_NAMES[f"ag{_g}.{_f}"] = 32 + 4 * _g + _i
CR_BY_NUMBER = {v: k for k, v in CR_NAMES.items()}


class AsmError(Exception):
    pass


def mnemonic_slots(name):
    if name in ("nop", "lih", "movi") or name in ALU3 or name in ALU_SHIFT_IMM or name in IMM_OPS:
        return SLOTS_ANY
    if name in ("abs", "shbi", "sat"):
        return SLOTS_ANY
    if name in MUL_OPS or name in ("dmac", "dmacs", "dmul", "fsr", "fsl", "fsri", "fsli", "cls") or name in XSH_FIELD:
        return SLOTS_XU
    if name in LOADS or name in STORES:
        return SLOTS_MEM
    if name in ("j", "call", "jr", "callr", "trap", "mtc", "mfc", "mti", "mfi", "loop0", "loop1") or name in SYS_PLAIN:
        return SLOTS_CTL
    if branch_condition(name) is not None:
        return SLOTS_CTL
    return None


def branch_condition(name):
    if name.startswith("br."):
        return BR_CONDS.get(name[3:])
    if name.startswith("b") and name not in ("bkpt",):
        return BR_CONDS.get(name[1:])
    return None


# EXPRESSIONS
_TOKEN = re.compile(r"0[xX][0-9a-fA-F_]+|0[bB][01_]+|\d[\d_]*|[A-Za-z_.][A-Za-z0-9_.]*")


def evaluate(text, symbols, allow_undefined=False):
    names = {}

    def rename(match):
        token = match.group(0)
        if token[0].isdigit():
            return token
        if token in ("hi", "lo"):
            return token
        key = f"s_{len(names)}"
        names[key] = token
        return key

    source = _TOKEN.sub(rename, text.strip())
    try:
        tree = ast.parse(source, mode="eval")
    except SyntaxError:
        raise AsmError(f"bad expression '{text.strip()}'")

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            symbol = names.get(node.id)
            if symbol in symbols:
                return symbols[symbol]
            if allow_undefined:
                return 0
            raise AsmError(f"undefined symbol '{symbol}'")
        if isinstance(node, ast.UnaryOp):
            value = walk(node.operand)
            if isinstance(node.op, ast.USub):
                return -value
            if isinstance(node.op, ast.UAdd):
                return value
            if isinstance(node.op, ast.Invert):
                return ~value
        if isinstance(node, ast.BinOp):
            left, right = walk(node.left), walk(node.right)
            ops = {
                ast.Add: lambda: left + right, ast.Sub: lambda: left - right,
                ast.Mult: lambda: left * right, ast.LShift: lambda: left << right,
                ast.RShift: lambda: left >> right, ast.BitAnd: lambda: left & right,
                ast.BitOr: lambda: left | right, ast.BitXor: lambda: left ^ right,
            }
            if type(node.op) in ops:
                return ops[type(node.op)]()
            if isinstance(node.op, (ast.Div, ast.FloorDiv, ast.Mod)):
                if right == 0:
                    raise AsmError("division by zero")
                return left // right if not isinstance(node.op, ast.Mod) else left % right
        if isinstance(node, ast.Call) and isinstance(node.func, ast.Name) and len(node.args) == 1:
            value = walk(node.args[0])
            if node.func.id == "hi":
                return (value >> 12) & 0xFFFFF
            if node.func.id == "lo":
                return value & 0xFFF
        raise AsmError(f"bad expression '{text.strip()}'")

    return walk(tree)


# OPERANDS
def parse_reg(text, prefix="r", count=32):
    t = text.strip().lower()
    m = re.fullmatch(prefix + r"(\d+)", t)
    if not m or int(m.group(1)) >= count:
        raise AsmError(f"expected {prefix}0..{prefix}{count - 1}, got '{text.strip()}'")
    return int(m.group(1))


def is_reg(text):
    return re.fullmatch(r"r(\d+)", text.strip().lower()) is not None and int(text.strip()[1:]) < 32


def check_range(value, low, high, what):
    if not low <= value <= high:
        raise AsmError(f"{what} {value} outside {low}..{high}")
    return value


def split_operands(text):
    parts, depth, current = [], 0, ""
    for ch in text:
        if ch in "([":
            depth += 1
        elif ch in ")]":
            depth -= 1
        if ch == "," and depth == 0:
            parts.append(current.strip())
            current = ""
        else:
            current += ch
    if current.strip():
        parts.append(current.strip())
    return parts


class Encoder:
    def __init__(self, symbols, pc, fall, raw=False):
        self.symbols = symbols
        self.pc = pc
        self.fall = fall
        self.raw = raw

    def value(self, text):
        return evaluate(text, self.symbols)

    def k_field(self, text):
        """Immediate with its fz field, as (fz << 12) | imm12."""
        t = text.strip()
        m = re.fullmatch(r"(i[0-3]|zx)\s*:\s*(.+)", t, re.IGNORECASE)
        if m:
            value = check_range(self.value(m.group(2)), 0, 0xFFF, "imm12")
            fz = 1 if m.group(1).lower() == "zx" else 4 + int(m.group(1)[1])
            return (fz << 12) | value
        value = check_range(self.value(t), -2048, 2047, "signed imm12")
        return value & 0xFFF

    def pair(self, text):
        reg = parse_reg(text)
        if reg & 1 and not self.raw:
            raise AsmError(f"pair register r{reg} is odd")
        return reg

    def mem_operand(self, text):
        t = text.strip()
        m = re.fullmatch(r"\[\s*(r\d+)\s*(?:([+-])\s*(.+?))?\s*\]", t, re.IGNORECASE)
        if not m:
            return None
        base = parse_reg(m.group(1))
        if m.group(3) is None:
            return base, 0
        if m.group(2) == "-":
            return base, self.k_field("-(" + m.group(3) + ")")
        return base, self.k_field(m.group(3))

    def encode(self, name, operands):
        ops = split_operands(operands)

        def need(n):
            if len(ops) != n:
                raise AsmError(f"'{name}' takes {n} operand(s), got {len(ops)}")

        def word(major, body):
            return (major << 25) | body

        def r_format(major, rd, ra, rb, fn):
            return word(major, (rd << 20) | (ra << 15) | (rb << 10) | fn)

        if name == "nop":
            need(0)
            return 0
        if name in ALU3:
            need(3)
            return r_format(1, parse_reg(ops[0]), parse_reg(ops[1]), parse_reg(ops[2]), ALU3[name])
        if name == "abs":
            need(2)
            return r_format(1, parse_reg(ops[0]), parse_reg(ops[1]), 0, 22)
        if name in ALU_SHIFT_IMM:
            need(3)
            amount = check_range(self.value(ops[2]), 0, 31, "shift")
            return r_format(1, parse_reg(ops[0]), parse_reg(ops[1]), amount, ALU_SHIFT_IMM[name])
        if name == "shbi":
            need(3)
            amount = check_range(self.value(ops[2]), -32, 31, "shift")
            fn = 35 if amount >= 0 else 99
            return r_format(1, parse_reg(ops[0]), parse_reg(ops[1]), amount & 31, fn)
        if name == "sat":
            need(3)
            bits = check_range(self.value(ops[2]), 1, 32, "saturation width")
            return r_format(1, parse_reg(ops[0]), parse_reg(ops[1]), bits - 1, 36)
        if name in IMM_OPS:
            need(3)
            return word(IMM_OPS[name], (parse_reg(ops[0]) << 20) | (parse_reg(ops[1]) << 15) | self.k_field(ops[2]))
        if name == "movi":
            need(2)
            return word(8, (parse_reg(ops[0]) << 20) | self.k_field(ops[1]))
        if name in MUL_OPS:
            need(3)
            fn = MUL_OPS[name]
            rd = self.pair(ops[0]) if fn >= 4 else parse_reg(ops[0])
            return r_format(9, rd, parse_reg(ops[1]), parse_reg(ops[2]), fn)
        if name in ("dmac", "dmacs"):
            need(4)
            shift = check_range(self.value(ops[3]), 0, 63, "shift")
            form = 1 if name == "dmacs" else 0
            return r_format(10, parse_reg(ops[0]), self.pair(ops[1]), parse_reg(ops[2]), (form << 6) | shift)
        if name == "dmul":
            need(5)
            shift = check_range(self.value(ops[4]), 0, 31, "shift")
            return word(11, (parse_reg(ops[0]) << 20) | (parse_reg(ops[1]) << 15) | (parse_reg(ops[2]) << 10)
                        | (parse_reg(ops[3]) << 5) | shift)
        if name in ("fsr", "fsl"):
            need(3)
            op = 0 if name == "fsr" else 1
            return r_format(12, parse_reg(ops[0]), self.pair(ops[1]), parse_reg(ops[2]), op << 7)
        if name in ("fsri", "fsli"):
            need(3)
            op = 2 if name == "fsri" else 3
            amount = check_range(self.value(ops[2]), 0, 31, "shift")
            return r_format(12, parse_reg(ops[0]), self.pair(ops[1]), 0, (op << 7) | amount)
        if name == "cls":
            need(2)
            return r_format(12, parse_reg(ops[0]), parse_reg(ops[1]), 0, 4 << 7)
        if name in XSH_FIELD:
            need(4)
            pos = check_range(self.value(ops[2]), 0, 31, "pos")
            length = check_range(self.value(ops[3]), 1, 32, "len")
            if pos + length > 32 and not self.raw:
                raise AsmError(f"pos + len = {pos + length} exceeds 32")
            return r_format(12, parse_reg(ops[0]), parse_reg(ops[1]), pos, (XSH_FIELD[name] << 7) | (length - 1))
        if name in LOADS or name in STORES:
            need(2)
            major, mop = LOADS.get(name) or STORES[name]
            rd = self.pair(ops[0]) if name in ("ld", "sd") else parse_reg(ops[0])
            ag = re.fullmatch(r"ag([0-7])", ops[1].strip().lower())
            if ag:
                return word(23, (rd << 20) | (int(ag.group(1)) << 17) | (mop << 13))
            mem = self.mem_operand(ops[1])
            if mem is None:
                raise AsmError(f"expected [rN+K] or agN, got '{ops[1]}'")
            return word(major, (rd << 20) | (mem[0] << 15) | mem[1])
        if name == "lih":
            need(2)
            k = parse_reg(ops[0], "i", 4)
            return word(24, (k << 20) | check_range(self.value(ops[1]), 0, 0xFFFFF, "imm20"))
        cond = branch_condition(name)
        if cond is not None:
            need(3)
            offset = self.offset(ops[2], 12)
            return word(25, (cond << 22) | (parse_reg(ops[0]) << 17) | (parse_reg(ops[1]) << 12) | offset)
        if name in ("j", "call"):
            need(1)
            return word(26 if name == "j" else 27, self.offset(ops[0], 25))
        if name in ("jr", "callr"):
            need(1)
            return word(28, (parse_reg(ops[0]) << 15) | ((0 if name == "jr" else 1) << 11))
        if name in SYS_PLAIN:
            need(0)
            return word(28, SYS_PLAIN[name] << 11)
        if name == "trap":
            need(1)
            return word(28, (5 << 11) | check_range(self.value(ops[0]), 0, 31, "trap code"))
        if name == "mtc":
            need(2)
            return word(28, (parse_reg(ops[1]) << 15) | (9 << 11) | (self.cr(ops[0]) << 5))
        if name == "mfc":
            need(2)
            return word(28, (parse_reg(ops[0]) << 20) | (10 << 11) | (self.cr(ops[1]) << 5))
        if name == "mti":
            need(2)
            return word(28, (parse_reg(ops[1]) << 15) | (11 << 11) | parse_reg(ops[0], "i", 4))
        if name == "mfi":
            need(2)
            return word(28, (parse_reg(ops[0]) << 20) | (12 << 11) | parse_reg(ops[1], "i", 4))
        if name in ("loop0", "loop1"):
            need(2)
            n = int(name[-1])
            end = self.value(ops[1])
            if (end - self.fall) % 4:
                raise AsmError("loop end is not word aligned to the body")
            length = (end - self.fall) // 4
            if length <= 0 and not self.raw:
                raise AsmError("loop body is empty or ends before it starts")
            check_range(length, 0, 8191, "loop length")
            if is_reg(ops[0]):
                count = parse_reg(ops[0]) << 18
            else:
                count = (1 << 23) | (check_range(self.value(ops[0]), 0, 1023, "loop count") << 13)
            return word(29, (n << 24) | count | length)
        raise AsmError(f"unknown mnemonic '{name}'")

    def cr(self, text):
        t = text.strip().lower()
        if t in CR_NAMES:
            return CR_NAMES[t]
        return check_range(self.value(t), 0, 63, "control register")

    def offset(self, text, bits):
        target = self.value(text)
        delta = target - self.pc
        if delta % 4:
            raise AsmError("branch target is not word aligned")
        words = delta // 4
        limit = 1 << (bits - 1)
        check_range(words, -limit, limit - 1, "branch offset")
        return words & ((1 << bits) - 1)


# BUNDLE RULES
def op_writes(word):
    """Data registers, immediate register, AG, MTC control register and loop written by one word."""
    major = (word >> 25) & 31
    rd = (word >> 20) & 31
    fn = word & 0x3FF
    data, imm, ag, cr, loop = set(), None, None, None, None
    if major in (1, 2, 3, 4, 5, 6, 7, 8, 10, 11, 12, 13, 14, 15, 16, 17):
        data = {rd}
    if (major == 9 and fn >= 4) or major == 18:
        data = {rd, rd + 1}
    elif major == 9:
        data = {rd}
    if major == 23:
        mop = (word >> 13) & 15
        ag = (word >> 17) & 7
        if mop < 8:
            data = {rd, rd + 1} if mop == 5 else {rd}
    if major == 24:
        imm = (word >> 20) & 3
    if major == 27:
        data = {31}
    if major == 28:
        sfn = (word >> 11) & 15
        if sfn == 1:
            data = {31}
        if sfn in (10, 12):
            data = {rd}
        if sfn == 11:
            imm = word & 3
        if sfn == 9:
            cr = (word >> 5) & 63
            if 6 <= cr <= 8:
                loop = 0
            elif 9 <= cr <= 11:
                loop = 1
    if major == 29:
        loop = (word >> 24) & 1
    return data, imm, ag, cr, loop


def check_bundle(words):
    writes = [op_writes(w) for w in words]
    for a in range(len(writes)):
        for b in range(a + 1, len(writes)):
            both = writes[a][0] & writes[b][0]
            if both:
                raise AsmError(f"two operations write r{min(both)}")
            if writes[a][1] is not None and writes[a][1] == writes[b][1]:
                raise AsmError(f"two operations write i{writes[a][1]}")
            if writes[a][2] is not None and writes[a][2] == writes[b][2]:
                raise AsmError(f"two memory operations use ag{writes[a][2]}")
            if writes[a][4] is not None and writes[a][4] == writes[b][4]:
                raise AsmError(f"two operations write loop {writes[a][4]}")
    for a, wa in enumerate(writes):
        if wa[3] is not None and wa[3] >= 32:
            for b, wb in enumerate(writes):
                if b != a and wb[2] == (wa[3] - 32) // 4:
                    raise AsmError(f"mtc writes ag{wb[2]} which a memory operation uses")


def place(names):
    """Slot of every operation, '.' marks a slot left empty on purpose."""
    slots, previous = [], -1
    for name in names:
        if name == ".":
            slot = previous + 1
        else:
            mask = mnemonic_slots(name)
            if mask is None:
                raise AsmError(f"unknown mnemonic '{name}'")
            slot = previous + 1
            while slot < 3 and not (mask >> slot) & 1:
                slot += 1
        if slot > 2:
            raise AsmError(f"no slot left for '{name}'")
        slots.append(slot)
        previous = slot
    return slots


def layout(slots, names):
    """Words of a bundle as (P, slot index into names or None for a filler NOP)."""
    out, previous = [], -1
    for index, (slot, name) in enumerate(zip(slots, names)):
        if name == ".":
            continue
        gap = slot - previous - 1
        if gap == 2:
            out.append((0, None))
            gap = 1
        out.append((gap, index))
        previous = slot
    if not out:
        raise AsmError("bundle has no operation")
    return out


# SOURCE PARSING
class Item:
    def __init__(self, kind, line, address, **fields):
        self.kind = kind
        self.line = line
        self.address = address
        self.__dict__.update(fields)


def strip_comment(text):
    for marker in (";", "#"):
        position = text.find(marker)
        if position >= 0:
            text = text[:position]
    return text


def split_op(text):
    t = text.strip()
    m = re.match(r"(\S+)\s*(.*)", t)
    return m.group(1).lower(), m.group(2)


class Assembler:
    def __init__(self, raw=False):
        self.raw = raw
        self.symbols = {}
        self.items = []
        self.section = "itcm"
        self.counters = dict(SECTION_BASE)
        self.entry = None
        self.region_state = {}
        self.ways = None

    @property
    def here(self):
        return self.counters[self.section]

    def advance(self, count):
        self.counters[self.section] += count

    def define(self, name, value, line):
        if name in self.symbols:
            raise AsmError(f"line {line}: symbol '{name}' defined twice")
        if re.fullmatch(r"(r\d+|i[0-3]|ag[0-7]|zx|hi|lo)", name.lower()):
            raise AsmError(f"line {line}: '{name}' is a reserved name")
        self.symbols[name] = value

    def pass_one(self, text):
        for number, original in enumerate(text.splitlines(), 1):
            try:
                self.parse_line(strip_comment(original), number)
            except AsmError as error:
                if str(error).startswith("line "):
                    raise
                raise AsmError(f"line {number}: {error}")

    def parse_line(self, text, number):
        while True:
            m = re.match(r"\s*([A-Za-z_][A-Za-z0-9_.]*)\s*:", text)
            if not m or re.fullmatch(r"(i[0-3]|zx)", m.group(1), re.IGNORECASE):
                break
            self.define(m.group(1), self.here, number)
            text = text[m.end():]
        text = text.strip()
        if not text:
            return
        if text.startswith(".") and len(text) > 1 and text[1].isalpha():
            self.directive(text, number)
            return
        names, operands = [], []
        for part in text.split("|"):
            if not part.strip():
                raise AsmError("empty operation between '|'")
            if part.strip() == ".":
                names.append(".")
                operands.append("")
                continue
            name, rest = split_op(part)
            names.append(name)
            operands.append(rest)
        slots = place(names)
        words = layout(slots, names)
        self.need_align(4)
        self.items.append(Item("bundle", number, self.here, names=names, operands=operands, words=words))
        self.advance(4 * len(words))

    def need_align(self, size):
        if self.here % size:
            raise AsmError(f"address 0x{self.here:x} is not {size}-byte aligned")

    def directive(self, text, number):
        name, rest = split_op(text)
        args = split_operands(rest)
        if name == ".org":
            self.counters[self.section] = evaluate(rest, self.symbols)
            if self.counters[self.section] < 0:
                raise AsmError(".org address is negative")
        elif name == ".section":
            section = rest.strip().lower()
            if section not in SECTION_BASE:
                raise AsmError(f"unknown section '{section}'")
            self.section = section
        elif name == ".equ":
            parts = re.match(r"([A-Za-z_][A-Za-z0-9_.]*)\s*,?\s*(.+)", rest.strip())
            if not parts:
                raise AsmError(".equ needs a name and a value")
            self.define(parts.group(1), evaluate(parts.group(2), self.symbols), number)
        elif name in (".word", ".half", ".byte"):
            size = {".word": 4, ".half": 2, ".byte": 1}[name]
            if not args:
                raise AsmError(f"{name} needs a value")
            self.need_align(size)
            self.items.append(Item("data", number, self.here, size=size, values=args))
            self.advance(size * len(args))
        elif name == ".space":
            self.advance(check_range(evaluate(rest, self.symbols), 0, 1 << 31, "space"))
        elif name == ".align":
            size = evaluate(rest, self.symbols)
            if size <= 0 or size & (size - 1):
                raise AsmError(".align needs a power of two")
            self.counters[self.section] = (self.here + size - 1) & ~(size - 1)
        elif name == ".entry":
            self.items.append(Item("entry", number, self.here, value=rest))
        elif name == ".region":
            parts = rest.split()
            states = {"loading": "loading", "sealed": "sealed", "live": "live"}
            if len(parts) != 2 or parts[1].lower() not in states:
                raise AsmError(".region takes a region number and loading, sealed or live")
            region = check_range(evaluate(parts[0], self.symbols), 0, 4, "region")
            self.region_state[region] = states[parts[1].lower()]
        elif name == ".ways":
            self.ways = check_range(evaluate(rest, self.symbols), 0, 3, "ways")
        elif name == ".bundle":
            if not self.raw:
                raise AsmError(".bundle needs --raw")
            words = []
            for part in rest.split("|"):
                m = re.fullmatch(r"\s*\{\s*([01])\s*,\s*([01])\s*\}\s*(.+?)\s*", part)
                if not m:
                    raise AsmError("a .bundle word is written {P,E} operation")
                words.append((int(m.group(1)), int(m.group(2)), m.group(3)))
            self.need_align(4)
            self.items.append(Item("raw", number, self.here, words=words))
            self.advance(4 * len(words))
        else:
            raise AsmError(f"unknown directive '{name}'")

    def pass_two(self):
        memory = {}

        def put(address, value, size, line):
            for i in range(size):
                a = address + i
                if a in memory:
                    raise AsmError(f"line {line}: byte 0x{a:08x} written twice")
                if not 0 <= a < 1 << 32:
                    raise AsmError(f"line {line}: address 0x{a:x} outside the 32-bit map")
                memory[a] = (value >> (8 * i)) & 0xFF

        for item in self.items:
            try:
                if item.kind == "bundle":
                    put_words = self.encode_bundle(item)
                    for i, w in enumerate(put_words):
                        put(item.address + 4 * i, w, 4, item.line)
                elif item.kind == "raw":
                    for i, w in enumerate(self.encode_raw(item)):
                        put(item.address + 4 * i, w, 4, item.line)
                elif item.kind == "data":
                    for i, text in enumerate(item.values):
                        value = evaluate(text, self.symbols)
                        check_range(value, -(1 << (8 * item.size - 1)), (1 << (8 * item.size)) - 1, "data value")
                        put(item.address + item.size * i, value & ((1 << (8 * item.size)) - 1), item.size, item.line)
                elif item.kind == "entry":
                    self.entry = evaluate(item.value, self.symbols) if item.value.strip() else item.address
            except AsmError as error:
                if str(error).startswith("line "):
                    raise
                raise AsmError(f"line {item.line}: {error}")
        return memory

    def encode_bundle(self, item):
        fall = item.address + 4 * len(item.words)
        encoder = Encoder(self.symbols, item.address, fall)
        encoded = []
        for p, index in item.words:
            body = 0 if index is None else encoder.encode(item.names[index], item.operands[index])
            encoded.append((p << 31) | body)
        check_bundle([w for w in encoded])
        encoded[-1] |= 1 << 30
        return encoded

    def encode_raw(self, item):
        fall = item.address + 4 * len(item.words)
        encoder = Encoder(self.symbols, item.address, fall, raw=True)
        out = []
        for p, e, text in item.words:
            name, rest = split_op(text)
            if re.fullmatch(r"[-+~(0-9].*", name):
                body = check_range(evaluate(text, self.symbols), 0, (1 << 30) - 1, "raw word")
            else:
                body = encoder.encode(name, rest)
            out.append((p << 31) | (e << 30) | body)
        return out

    def assemble(self, text):
        self.pass_one(text)
        memory = self.pass_two()
        return memory


def image_lines(memory, entry, region_state, ways):
    words = {}
    for address, byte in memory.items():
        base = address & ~3
        words[base] = words.get(base, 0) | (byte << (8 * (address & 3)))
    lines = [f"boot {entry or 0:08x}"]
    if ways is not None:
        lines.append(f"ways {ways}")
    used = set()
    for address in words:
        if address < ITCM_FIXED_SIZE:
            used.add(address // ITCM_REGION_SIZE)
        elif address < ITCM_FIXED_SIZE + 3 * ITCM_WAY_SIZE:
            used.add(4)
    states = {r: "live" for r in used}
    states.update(region_state)
    for region in sorted(states):
        if states[region] != "loading":
            lines.append(f"{states[region]} {region}")
    for address in sorted(words):
        lines.append(f"{address:08x} {words[address]:08x}")
    return lines


def assemble_text(text, raw=False):
    asm = Assembler(raw=raw)
    memory = asm.assemble(text)
    return image_lines(memory, asm.entry, asm.region_state, asm.ways), asm


# DISASSEMBLER
def sx(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def k_text(word):
    fz, imm12 = (word >> 12) & 7, word & 0xFFF
    if fz == 0:
        return str(sx(imm12, 12))
    if fz == 1:
        return f"zx:0x{imm12:03x}"
    if fz >= 4:
        return f"i{fz - 4}:0x{imm12:03x}"
    return None


def disassemble_word(word, pc, fall):
    """Assembly text of one operation, or None when it does not decode."""
    major = (word >> 25) & 31
    rd, ra, rb, fn = (word >> 20) & 31, (word >> 15) & 31, (word >> 10) & 31, word & 0x3FF
    if major == 0:
        return "nop" if word & 0x1FFFFFF == 0 else None
    if major == 1:
        names = {v: k for k, v in ALU3.items()}
        if fn in names:
            return f"{names[fn]} r{rd}, r{ra}, r{rb}"
        if fn == 22 and rb == 0:
            return f"abs r{rd}, r{ra}"
        shifts = {v: k for k, v in ALU_SHIFT_IMM.items()}
        if fn in shifts:
            return f"{shifts[fn]} r{rd}, r{ra}, {rb}"
        if fn in (35, 99):
            return f"shbi r{rd}, r{ra}, {rb if fn == 35 else rb - 32}"
        if fn == 36:
            return f"sat r{rd}, r{ra}, {rb + 1}"
        return None
    if 2 <= major <= 7:
        k = k_text(word)
        names = {v: n for n, v in IMM_OPS.items()}
        return None if k is None else f"{names[major]} r{rd}, r{ra}, {k}"
    if major == 8:
        k = k_text(word)
        return None if k is None or ra else f"movi r{rd}, {k}"
    if major == 9:
        names = {v: n for n, v in MUL_OPS.items()}
        return f"{names[fn]} r{rd}, r{ra}, r{rb}" if fn in names else None
    if major == 10:
        form = fn >> 6
        if form > 1:
            return None
        return f"{'dmacs' if form else 'dmac'} r{rd}, r{ra}, r{rb}, {fn & 63}"
    if major == 11:
        return f"dmul r{rd}, r{ra}, r{rb}, r{(word >> 5) & 31}, {word & 31}"
    if major == 12:
        op = fn >> 7
        if op in (0, 1) and not fn & 0x7F:
            return f"{'fsr' if op == 0 else 'fsl'} r{rd}, r{ra}, r{rb}"
        if op in (2, 3) and not rb and not fn & 0x60:
            return f"{'fsri' if op == 2 else 'fsli'} r{rd}, r{ra}, {fn & 31}"
        if op == 4 and not rb and not fn & 0x7F:
            return f"cls r{rd}, r{ra}"
        if op >= 5 and not fn & 0x60:
            names = {v: n for n, v in XSH_FIELD.items()}
            return f"{names[op]} r{rd}, r{ra}, {rb}, {(fn & 31) + 1}"
        return None
    if 13 <= major <= 22:
        k = k_text(word)
        names = {v[0]: n for n, v in list(LOADS.items()) + list(STORES.items())}
        if k is None:
            return None
        return f"{names[major]} r{rd}, [r{ra}+{k}]"
    if major == 23:
        mop = (word >> 13) & 15
        names = {v[1]: n for n, v in list(LOADS.items()) + list(STORES.items())}
        if word & 0x1FFF or mop not in names:
            return None
        return f"{names[mop]} r{rd}, ag{(word >> 17) & 7}"
    if major == 24:
        if word & 0x01C00000:
            return None
        return f"lih i{(word >> 20) & 3}, 0x{word & 0xFFFFF:05x}"
    if major == 25:
        cond = (word >> 22) & 7
        names = {v: n for n, v in BR_CONDS.items()}
        if cond not in names:
            return None
        target = (pc + 4 * sx(word, 12)) & 0xFFFFFFFF
        return f"b{names[cond]} r{(word >> 17) & 31}, r{(word >> 12) & 31}, 0x{target:08x}"
    if major in (26, 27):
        target = (pc + 4 * sx(word, 25)) & 0xFFFFFFFF
        return f"{'j' if major == 26 else 'call'} 0x{target:08x}"
    if major == 28:
        sfn, cr, imm5 = (word >> 11) & 15, (word >> 5) & 63, word & 31
        rest = word & 0x01FF87FF
        plain = {v: n for n, v in SYS_PLAIN.items()}
        if sfn in (0, 1) and rest & ~0xF8000 == 0:
            return f"{'jr' if sfn == 0 else 'callr'} r{ra}"
        if sfn in plain and rest == 0:
            return plain[sfn]
        if sfn == 5 and rest & ~0x1F == 0:
            return f"trap {imm5}"
        cr_name = CR_BY_NUMBER.get(cr, str(cr))
        if sfn == 9 and rest & ~0xF87E0 == 0:
            return f"mtc {cr_name}, r{ra}"
        if sfn == 10 and rest & ~0x1F007E0 == 0:
            return f"mfc r{rd}, {cr_name}"
        if sfn == 11 and rest & ~0xF8003 == 0:
            return f"mti i{imm5 & 3}, r{ra}"
        if sfn == 12 and rest & ~0x1F00003 == 0:
            return f"mfi r{rd}, i{imm5 & 3}"
        return None
    if major == 29:
        n, length = (word >> 24) & 1, word & 0x1FFF
        if (word >> 23) & 1:
            count = str((word >> 13) & 0x3FF)
        elif (word >> 13) & 31:
            return None
        else:
            count = f"r{(word >> 18) & 31}"
        return f"loop{n} {count}, 0x{(fall + 4 * length) & 0xFFFFFFFF:08x}"
    return None


def disassemble_bundle(words, pc):
    """Text of one bundle from its words, in the syntax the assembler reads back."""
    fall = pc + 4 * len(words)
    texts, counter, ok = [], 0, words[-1] >> 30 & 1 == 1
    slots = []
    for w in words:
        counter += w >> 31
        if counter > 2:
            ok = False
            break
        text = disassemble_word(w & 0x3FFFFFFF, pc, fall)
        if text is None:
            ok = False
            break
        slots.append((counter, text))
        counter += 1
    if ok:
        previous = -1
        for slot, text in slots:
            texts.extend(["."] * (slot - previous - 1))
            texts.append(text)
            previous = slot
        line = " | ".join(texts)
        try:
            if [w & ~(1 << 30) for w in words] == [w & ~(1 << 30) for w in reassemble_line(line, pc)]:
                return line
        except AsmError:
            pass
    raw = []
    for w in words:
        raw.append(f"{{{w >> 31},{(w >> 30) & 1}}} 0x{w & 0x3FFFFFFF:08x}")
    return ".bundle " + " | ".join(raw)


def reassemble_line(line, pc):
    asm = Assembler(raw=True)
    memory = asm.assemble(f".org 0x{pc:x}\n{line}\n")
    count = len(memory) // 4
    return [sum(memory[pc + 4 * i + b] << (8 * b) for b in range(4)) for i in range(count)]


def read_image(path):
    words, header = {}, []
    with open(path) as f:
        for line in f:
            line = line.split("#")[0].strip()
            if not line:
                continue
            parts = line.split()
            if parts[0] in ("boot", "live", "sealed", "ways"):
                header.append(line)
                continue
            words[int(parts[0], 16)] = int(parts[1], 16)
    return header, words


def disassemble_image(path):
    header, words = read_image(path)
    out = []
    for line in header:
        key, value = line.split()
        if key == "boot":
            out.append(f".entry 0x{int(value, 16):08x}")
        elif key == "ways":
            out.append(f".ways {value}")
        else:
            out.append(f".region {value} {key}")
    address, expected = None, None
    ordered = sorted(words)
    index = 0
    while index < len(ordered):
        address = ordered[index]
        if address != expected:
            out.append(f".org 0x{address:08x}")
        if address >= ITCM_FIXED_SIZE + 3 * ITCM_WAY_SIZE and address < SECTION_BASE["dram"]:
            out.append(f".word 0x{words[address]:08x}")
            expected = address + 4
            index += 1
            continue
        bundle = []
        while len(bundle) < 3 and address + 4 * len(bundle) in words:
            w = words[address + 4 * len(bundle)]
            bundle.append(w)
            if (w >> 30) & 1:
                break
        out.append(disassemble_bundle(bundle, address))
        expected = address + 4 * len(bundle)
        index += len(bundle)
    return out


def main(argv=None):
    parser = argparse.ArgumentParser(description="manzanita assembler")
    parser.add_argument("source", help="assembly source, or an image with --dis")
    parser.add_argument("-o", "--output", help="image file, standard output by default")
    parser.add_argument("--raw", action="store_true", help="accept .bundle with explicit P and E bits")
    parser.add_argument("--dis", action="store_true", help="disassemble an image")
    args = parser.parse_args(argv)
    try:
        if args.dis:
            lines = disassemble_image(args.source)
        else:
            with open(args.source) as f:
                text = f.read()
            lines, _ = assemble_text(text, raw=args.raw)
    except AsmError as error:
        print(f"{args.source}: {error}", file=sys.stderr)
        return 1
    except OSError as error:
        print(f"mzasm: {error}", file=sys.stderr)
        return 1
    output = "\n".join(lines) + "\n"
    if args.output:
        with open(args.output, "w") as f:
            f.write(output)
    else:
        sys.stdout.write(output)
    return 0


if __name__ == "__main__":
    sys.exit(main())
