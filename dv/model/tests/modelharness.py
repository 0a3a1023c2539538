import ctypes
import os
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL_DIR = os.path.dirname(HERE)
sys.path.insert(0, os.path.join(os.path.dirname(MODEL_DIR), "asm"))

import mzasm  # noqa: E402

BUILD_DIR = os.environ.get("MZ_MODEL_BUILD", os.path.join(tempfile.gettempdir(), "mz_model_build"))
MODEL_SOURCE = os.environ.get("MZ_MODEL_SOURCE", os.path.join(MODEL_DIR, "mz_model.c"))

FIELDS = [
    "PC", "LEN", "NEXT_PC", "TRAP", "CAUSE", "FADDR", "RD_WE", "RD_PAIR", "RD", "RD_LO", "RD_HI",
    "IMM_WE", "IMM_IDX", "IMM_DATA", "ST_VALID", "ST_ADDR", "ST_SIZE", "ST_LO", "ST_HI",
    "AG_WE", "AG_IDX", "AG_VAL", "CR_WE", "CR_IDX", "CR_DATA", "LOOP_WE", "LOOP_START",
    "LOOP_END", "LOOP_COUNT", "WORD",
]
FIELD = {name: number for number, name in enumerate(FIELDS)}
PER_SLOT = {"RD_WE", "RD_PAIR", "RD", "RD_LO", "RD_HI", "IMM_WE", "IMM_IDX", "IMM_DATA", "WORD"}
PER_MEM = {"ST_VALID", "ST_ADDR", "ST_SIZE", "ST_LO", "ST_HI", "AG_WE", "AG_IDX", "AG_VAL",
           "LOOP_WE", "LOOP_START", "LOOP_END", "LOOP_COUNT"}

CAUSE = {
    "ILLEGAL": 1, "FETCH_REGION": 2, "FETCH_UNMAPPED": 3, "FETCH_MPU": 4, "FETCH_BUS": 5,
    "LOAD_MISALIGNED": 6, "STORE_MISALIGNED": 7, "LOAD_UNMAPPED": 8, "STORE_UNMAPPED": 9,
    "LOAD_MPU": 10, "STORE_MPU": 11, "LOAD_BUS": 12, "PRIVILEGE": 13, "TRAP": 14, "BREAKPOINT": 15,
}
CR = dict(mzasm.CR_NAMES)
DTCM = 0x0010_0000
CREG = 0x0020_0000
DRAM = 0x8000_0000
MASK32 = 0xFFFF_FFFF


def build():
    """Compile the model as a shared library for ctypes, failing loudly."""
    os.makedirs(BUILD_DIR, exist_ok=True)
    target = os.path.join(BUILD_DIR, "libmzmodel_test.so")
    command = ["cc", "-O2", "-std=c11", "-Wall", "-Wextra", "-Werror", "-fPIC", "-shared",
               "-I", MODEL_DIR, "-o", target, MODEL_SOURCE] + os.environ.get("MZ_MODEL_CFLAGS", "").split()
    subprocess.run(command, check=True)
    return target


_LIB = None


def library():
    global _LIB
    if _LIB is None:
        lib = ctypes.CDLL(build())
        u32, i32 = ctypes.c_uint, ctypes.c_int
        lib.mzm_reset.argtypes = [u32]
        lib.mzm_write8.argtypes = [u32, ctypes.c_ubyte]
        lib.mzm_read8.argtypes = [u32]
        lib.mzm_read8.restype = ctypes.c_ubyte
        lib.mzm_set_region_state.argtypes = [i32, i32]
        lib.mzm_step.restype = i32
        lib.mzm_last.argtypes = [i32, i32]
        lib.mzm_last.restype = u32
        for name in ("mzm_get_reg", "mzm_get_imm", "mzm_get_cr"):
            getattr(lib, name).argtypes = [i32]
            getattr(lib, name).restype = u32
        lib.mzm_get_pc.restype = u32
        lib.mzm_irq.argtypes = [i32]
        lib.mzm_set_itcm_ways.argtypes = [i32]
        lib.mzm_set_irq_level.argtypes = [i32, i32]
        lib.mzm_waiting.restype = i32
        lib.mzm_irq_depth.restype = i32
        lib.mzm_set_irq_lines.argtypes = [u32]
        lib.mzm_set_irq_recent.argtypes = [u32]
        lib.mzm_irq_pending.argtypes = [i32]
        lib.mzm_irq_pending.restype = u32
        lib.mzm_irq_legal.argtypes = [i32]
        lib.mzm_irq_legal.restype = i32
        lib.mzm_irq_best.restype = i32
        lib.mzm_irq_unsettled.restype = i32
        lib.mzm_irq_edges.argtypes = [u32]
        lib.mzm_irq_edges_unsure.argtypes = [u32]
        lib.mzm_irq_unsure.restype = u32
        lib.mzm_dbg_set_watch.argtypes = [i32, u32, u32, u32]
        lib.mzm_dbg_events.restype = i32
        lib.mzm_mpu_switch.argtypes = [i32]
        lib.mzm_mpu_active.restype = i32
        _LIB = lib
    return _LIB


class Model:
    """One program in the model, loaded from assembly source."""

    def __init__(self, source, raw=False, regions=None, words=None):
        self.lib = library()
        self.lib.mzm_clear_memory()
        if words is not None:
            lines = ["boot 00000000", "live 0"] + [f"{a:08x} {w:08x}" for a, w in sorted(words.items())]
        else:
            lines, _ = mzasm.assemble_text(source, raw=raw)
        boot = 0
        for line in lines:
            parts = line.split()
            if parts[0] == "boot":
                boot = int(parts[1], 16)
            elif parts[0] in ("live", "sealed"):
                self.lib.mzm_set_region_state(int(parts[1]), 2 if parts[0] == "live" else 1)
            elif parts[0] == "ways":
                self.lib.mzm_set_itcm_ways(int(parts[1]))
            else:
                self.write32(int(parts[0], 16), int(parts[1], 16))
        for region, state in (regions or {}).items():
            self.lib.mzm_set_region_state(region, state)
        self.lib.mzm_reset(boot)
        self.records = []

    def allow_user(self):
        """One MPU region over the whole map with every permission, in set 1, made active."""
        region = CREG + 0x2200
        self.write32(region, 0)
        self.write32(region + 4, 0xFFFF_FFE0)
        self.write32(region + 8, 0x177)
        self.lib.mzm_mpu_switch(1)

    def write32(self, address, value):
        for i in range(4):
            self.lib.mzm_write8(address + i, (value >> (8 * i)) & 0xFF)

    def read(self, address, size):
        return sum(self.lib.mzm_read8(address + i) << (8 * i) for i in range(size))

    def record(self):
        out = {}
        for name, number in FIELD.items():
            if name in PER_SLOT:
                out[name] = [self.lib.mzm_last(number, i) for i in range(3)]
            elif name in PER_MEM:
                out[name] = [self.lib.mzm_last(number, i) for i in range(2)]
            else:
                out[name] = self.lib.mzm_last(number, 0)
        return out

    def step(self):
        status = self.lib.mzm_step()
        record = self.record()
        if status in (0, 1):
            self.records.append(record)
        return status, record

    def run(self, limit=10000, stop_on_trap=False):
        """Steps until trap 31 ends the test, returning the records."""
        for _ in range(limit):
            status, record = self.step()
            if status < 0:
                raise RuntimeError(f"model error {status}")
            if status == 2:
                return "wfi"
            if status == 1:
                cause = record["CAUSE"]
                if cause & 31 == CAUSE["TRAP"] and (cause >> 8) & 31 == 31:
                    return "end"
                if stop_on_trap:
                    return "trap"
        return "limit"

    def reg(self, r):
        return self.lib.mzm_get_reg(r)

    def imm(self, k):
        return self.lib.mzm_get_imm(k)

    def cr(self, name):
        return self.lib.mzm_get_cr(CR[name] if isinstance(name, str) else name)

    def pc(self):
        return self.lib.mzm_get_pc()


def load_const(reg, value, scratch="i3"):
    """Two bundles that set a data register to any 32-bit value."""
    value &= MASK32
    return f"lih {scratch}, 0x{value >> 12:05x}\nmovi r{reg}, {scratch}:0x{value & 0xFFF:03x}\n"


def setup_regs(values):
    return "".join(load_const(r, v) for r, v in values.items())


def s32(x):
    x &= MASK32
    return x - (1 << 32) if x >> 31 else x


def u32(x):
    return x & MASK32


def sat32(x):
    return u32(max(-(1 << 31), min((1 << 31) - 1, x)))
