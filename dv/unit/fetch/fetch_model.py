#!/usr/bin/env python3
"""Instruction image generator and bundle reference model for the fetch testbench."""

import argparse
import os
import random

# ADDRESS MAP
ITCM_BYTES = 0x0002_0000
REGION4_BASE = 0x0002_0000
REGION4_MAX_BYTES = 0x0000_6000
REGION_BYTES = 0x8000
DTCM_BASE = 0x0010_0000
DRAM_BASE = 0x8000_0000

# FETCH CAUSES
CAUSE_NONE = 0
CAUSE_FETCH_REGION = 2
CAUSE_FETCH_UNMAPPED = 3
CAUSE_FETCH_BUS = 5

# A faulting word stands for a NOP that ends the bundle
FAULT_WORD = 0x4000_0000

BIT_P = 1 << 31
BIT_E = 1 << 30


class Image:
    def __init__(self, live):
        self.live = live  # region 0 to 4
        self.words = {}
        self.bus_error = set()
        self.windows = []

    def fault(self, addr):
        if addr < ITCM_BYTES:
            return CAUSE_NONE if self.live[addr // REGION_BYTES] else CAUSE_FETCH_REGION
        if REGION4_BASE <= addr < REGION4_BASE + REGION4_MAX_BYTES:
            return CAUSE_NONE if self.live[4] else CAUSE_FETCH_REGION
        if addr >= DRAM_BASE:
            return CAUSE_FETCH_BUS if addr in self.bus_error else CAUSE_NONE
        return CAUSE_FETCH_UNMAPPED

    def bundle(self, pc):
        """Bundle at pc, by the slot counter rule of the instruction set."""
        counter = 0
        slots = [0, 0, 0]
        illegal = False
        cause = CAUSE_NONE
        faddr = 0
        length = 0
        for index in range(3):
            addr = (pc + 4 * index) & 0xFFFF_FFFF
            word = self.words[addr]
            word_cause = self.fault(addr)
            if word_cause != CAUSE_NONE:
                cause = word_cause
                faddr = addr
                word = FAULT_WORD
            if word & BIT_P:
                counter += 1
            if counter >= 3:
                illegal = True
            else:
                slots[counter] = word
            counter += 1
            length = index + 1
            if word & BIT_E:
                break
        else:
            illegal = True
        return length, slots, illegal, cause, faddr


# STREAM GENERATION
def random_payload(rng):
    return rng.getrandbits(30)


def gen_bundle(rng, mix):
    """Words of one bundle as (P, E) patterns with random payloads."""
    roll = rng.random()
    if mix == "three":
        pattern = [(0, 0), (0, 0), (0, 1)]
    elif roll < 0.70:
        length = rng.choice([1, 2, 3])
        while True:
            pattern = [(rng.random() < 0.3, 0) for _ in range(length)]
            pattern[-1] = (pattern[-1][0], 1)
            if sum(p for p, _ in pattern) + length <= 3:
                break
    elif roll < 0.85:
        pattern = rng.choice([
            [(1, 0), (1, 1)],
            [(0, 0), (0, 0), (0, 0)],
            [(0, 0), (0, 0), (1, 1)],
            [(1, 0), (0, 0), (0, 1)],
            [(0, 0), (1, 0), (0, 1)],
            [(1, 0), (1, 0), (1, 1)],
        ])
    else:
        pattern = [(rng.getrandbits(1), rng.getrandbits(1))]
    return [(p << 31) | (e << 30) | random_payload(rng) for p, e in pattern]


def fill_window(image, rng, start, end, mix, bus_error_rate=0.0):
    addr = start
    while addr < end:
        for word in gen_bundle(rng, mix):
            if addr >= end:
                break
            image.words[addr] = word
            if addr >= DRAM_BASE and rng.random() < bus_error_rate:
                image.bus_error.add(addr)
            addr += 4
    image.windows.append((start, end))


def build(seed, mode):
    rng = random.Random(seed)
    if mode == "throughput":
        image = Image([True] * 5)
        fill_window(image, rng, 0x0000_0000, 0x0001_0000, "mix")
        fill_window(image, rng, 0x0001_0000, 0x0002_0000, "three")
        return image

    live = [True] + [rng.random() < 0.5 for _ in range(4)]
    image = Image(live)
    fill_window(image, rng, 0x0000_0100, 0x0000_1100, "mix")
    fill_window(image, rng, 0x0000_7C00, 0x0000_8400, "mix")
    fill_window(image, rng, 0x0001_FE00, 0x0002_0200, "mix")
    fill_window(image, rng, 0x0002_5E00, 0x0002_6200, "mix")
    fill_window(image, rng, DTCM_BASE, DTCM_BASE + 0x200, "mix")
    fill_window(image, rng, DRAM_BASE, DRAM_BASE + 0x800, "mix", 0.03)
    return image


def write(image, out):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "mem.txt"), "w") as mem:
        for addr in sorted(image.words):
            mem.write("%08x %08x %d\n" % (addr, image.words[addr], addr in image.bus_error))
    with open(os.path.join(out, "exp.txt"), "w") as exp:
        for start, end in image.windows:
            for pc in range(start, end - 8, 4):
                length, slots, illegal, cause, faddr = image.bundle(pc)
                exp.write("%08x %d %08x %08x %08x %d %d %08x\n" %
                          (pc, length, slots[0], slots[1], slots[2], illegal, cause, faddr))
    with open(os.path.join(out, "windows.txt"), "w") as windows:
        for start, end in image.windows:
            windows.write("%08x %08x\n" % (start, end))
    with open(os.path.join(out, "live.txt"), "w") as live:
        live.write(" ".join(str(int(state)) for state in image.live) + "\n")


def self_check():
    """Examples of the slot assignment table in the instruction set."""
    image = Image([True] * 5)
    cases = [
        ([(0, 1)], ["A", None, None], False, 1),
        ([(1, 1)], [None, "A", None], False, 1),
        ([(0, 0), (1, 1)], ["A", None, "B"], False, 2),
        ([(1, 0), (0, 1)], [None, "A", "B"], False, 2),
        ([(0, 0), (0, 0), (0, 1)], ["A", "B", "C"], False, 3),
        ([(1, 0), (1, 1)], None, True, 2),
        ([(0, 0), (0, 0), (0, 0)], None, True, 3),
    ]
    for pattern, slots, illegal, length in cases:
        words = [(p << 31) | (e << 30) | (index + 1) for index, (p, e) in enumerate(pattern)]
        for index in range(3):
            image.words[index * 4] = words[index] if index < len(words) else BIT_E
        got_length, got_slots, got_illegal, _, _ = image.bundle(0)
        assert got_length == length and got_illegal == illegal, pattern
        if slots is not None:
            names = {word: chr(ord("A") + index) for index, word in enumerate(words)}
            assert [names.get(word) for word in got_slots] == slots, pattern


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=["random", "throughput"], default="random")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    self_check()
    write(build(args.seed, args.mode), args.out)


if __name__ == "__main__":
    main()
