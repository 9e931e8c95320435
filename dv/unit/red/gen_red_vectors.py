#!/usr/bin/env python3
# ============================================================================
# gen_red_vectors.py  Reduction channel test vectors
# ============================================================================
"""Writes the gbuf image, the REDUCE commands and their expected vectors.

The results follow the Cupar-NPU Interface Specification, section 5.8, with
the rounding of section 3.2 taken from the reference model
(cprmodel.formats.fi32_round). At BLOCK = 32 the commands name core 0 and
core 1 in turn. Two files are written for each build size
(BLOCK of 32 and 8):

  mem_<B>.hex   the gbuf image, one word a line, from address 0
  cmds_<B>.hex  32-bit words, one a line:
                  number of commands
                  per command:
                    16 command dwords
                    flags: [0] abort, [1] rate case (no other traffic),
                           [2] rate case together with the next command,
                           which is of the other core,
                           [31:16] idle cycles before the command
                    abort delay in cycles after the command is taken
                    number of vector words W
                    W times: word address, then BLOCK / 4 lanes

An aborted command may leave any of its vector words unwritten, so the
testbench accepts either the expected word or the image's old word there.
"""

import argparse
import os
import random
import sys
from fractions import Fraction

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from cprmodel.formats import (  # noqa: E402
    FI32_MASK, FI32_MAX_NEG, FI32_MAX_POS, fi32_pack, fi32_round, fi32_unpack)

MAX, SUM, SUMSQ = 0, 1, 2
GBUF_WORDS = {32: 16384, 8: 2048}


# ----------------------------------------------------------------------------
# gbuf image
# ----------------------------------------------------------------------------

class Image:
    def __init__(self, block, rng):
        self.block = block
        self.lanes = block // 4
        self.size = GBUF_WORDS[block]
        self.rng = rng
        self.words = [rng.getrandbits(8 * block) for _ in range(self.size)]
        self.next = 0
        self.out_next = self.size

    def take(self, count):
        base = self.next
        self.next += count
        assert self.next <= self.out_next, "gbuf image is full"
        return base

    def take_out(self, count):
        self.out_next -= count
        assert self.out_next >= self.next, "gbuf image is full"
        return self.out_next


def pack_bytes(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (width * i)
    return word


# ----------------------------------------------------------------------------
# Tensor contents
# ----------------------------------------------------------------------------

def pick_exp(rng, style):
    if style in ("extreme", "extreme_masked"):
        return rng.choice([-128, -127, -100, -65, -64, -63, 0, 62, 63, 64, 65,
                           100, 126, 127, rng.randint(-128, 127)])
    r = rng.random()
    if r < 0.05:
        return -128
    if r < 0.08:
        return 127
    if r < 0.15:
        return rng.randint(-128, 127)
    return rng.randint(-8, 8)


def mx_row(rng, block, style, masked_row):
    if masked_row:
        return [-128] * block
    if style in ("masked", "extreme_masked"):
        return [-128 if rng.random() < 0.2 else rng.randint(-128, 127)
                for _ in range(block)]
    r = rng.random()
    if r < 0.05:
        return [0] * block
    if r < 0.15:
        return [rng.choice([-128, 127]) for _ in range(block)]
    if r < 0.3:
        return [rng.randint(-3, 3) for _ in range(block)]
    return [rng.randint(-128, 127) for _ in range(block)]


def fi32_value(rng, style):
    r = rng.random()
    if r < 0.08:
        return FI32_MASK
    if r < 0.12:
        return 0
    if r < 0.15:
        return fi32_pack(0, rng.randint(-128, 127))
    if r < 0.2:
        return rng.choice([FI32_MAX_POS, FI32_MAX_NEG])
    if r < 0.3:
        # Not normalized: a small fraction at any exponent
        return fi32_pack(rng.randint(-300, 300), rng.randint(-128, 127))
    if r < 0.35:
        return fi32_pack(rng.randint(-(1 << 23), (1 << 23) - 1), -128)
    exp = rng.randint(-128, 126) if rng.random() < 0.2 else rng.randint(-6, 6)
    frac = rng.randint(1 << 22, (1 << 23) - 1)
    if rng.random() < 0.5:
        frac = -frac if rng.random() < 0.9 else -(1 << 23)
    return fi32_pack(frac, exp)


# ----------------------------------------------------------------------------
# Reference results (section 5.8)
# ----------------------------------------------------------------------------

def mx_value(m, e):
    return Fraction(m) * Fraction(2) ** e


def row_result(kind, fi32, masked, blocks_of_row):
    """blocks_of_row: per block, (exponent, elements) or a list of FI32."""
    if fi32:
        best = None
        for values in blocks_of_row:
            for w in values:
                if w == FI32_MASK:
                    continue
                frac, exp = fi32_unpack(w)
                v = Fraction(frac) * Fraction(2) ** exp
                if best is None or v > best[0]:
                    best = (v, frac, exp)
        return FI32_MASK if best is None else fi32_round(best[1], best[2])

    if kind == MAX:
        best = None
        for e, elems in blocks_of_row:
            for m in elems:
                if masked and m == -128:
                    continue
                v = mx_value(m, e)
                if best is None or v > best[0]:
                    best = (v, m, e)
        return FI32_MASK if best is None else fi32_round(best[1], best[2])

    running = 0
    for e, elems in blocks_of_row:
        live = [m for m in elems if not (masked and m == -128)]
        if kind == SUM:
            s, se = sum(live), e
        else:
            s, se = sum(m * m for m in live), 2 * e
        frac, exp = fi32_unpack(running)
        base = min(exp, se)
        running = fi32_round((frac << (exp - base)) + (s << (se - base)), base)
    return running


# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------

def make_case(img, kind, fi32, masked, rows, blocks, style, layout="plain",
              flags=0, gap=0, abort_delay=0, core=0):
    rng = img.rng
    block = img.block
    groups = (rows + block - 1) // block
    full_rows = min(rows, block)
    tile = 4 * full_rows if fi32 else 1 + full_rows

    if layout == "interleaved":
        # Groups side by side inside each block column
        pitch_g = tile if groups > 1 else 0
        pitch_k = groups * tile
        span = blocks * pitch_k
    else:
        pitch_k = tile + (rng.randint(0, 3) if layout == "gaps" else 0)
        pitch_g = blocks * pitch_k + (rng.randint(0, 5) if layout == "gaps" else 0)
        if groups == 1:
            pitch_g = rng.choice([0, pitch_g])
        span = groups * pitch_g if groups > 1 else blocks * pitch_k
    if blocks == 1 and layout != "interleaved":
        pitch_k = rng.choice([0, pitch_k])
    base = img.take(span + 1)

    masked_rows = set()
    if style in ("masked", "extreme_masked", "fi32_masked"):
        masked_rows = {r for r in range(rows) if rng.random() < 0.15}
    data = [[] for _ in range(rows)]

    for g in range(groups):
        rg = min(block, rows - g * block)
        for k in range(blocks):
            at = base + g * pitch_g + k * pitch_k
            if fi32:
                for r in range(rg):
                    row = g * block + r
                    values = [FI32_MASK if row in masked_rows else fi32_value(rng, style)
                              for _ in range(block)]
                    data[row].append(values)
                    for w in range(4):
                        img.words[at + 4 * r + w] = pack_bytes(
                            values[w * img.lanes:(w + 1) * img.lanes], 32)
            else:
                exps = [rng.randint(-128, 127) for _ in range(block)]
                for r in range(rg):
                    row = g * block + r
                    elems = mx_row(rng, block, style, row in masked_rows)
                    exps[r] = pick_exp(rng, style)
                    data[row].append((exps[r], elems))
                    img.words[at + 1 + r] = pack_bytes(elems, 8)
                img.words[at] = pack_bytes(exps, 8)

    results = [row_result(kind, fi32, masked, data[r]) for r in range(rows)]
    nwords = (rows + img.lanes - 1) // img.lanes
    out = img.take_out(nwords)
    vector = []
    for w in range(nwords):
        lanes = [results[w * img.lanes + l] if w * img.lanes + l < rows else 0
                 for l in range(img.lanes)]
        vector.append((out + w, lanes))

    dw = [0] * 16
    dw[0] = 0x05 | (core << 8) | (kind << 9) | (fi32 << 11) | (masked << 12)
    dw[1] = rows | (blocks << 16)
    dw[2] = base | (pitch_k << 16)
    dw[3] = pitch_g | (out << 16)
    return {"dw": dw, "flags": flags | (gap << 16), "abort_delay": abort_delay,
            "vector": vector}


def build_cases(block, seed):
    rng = random.Random(seed)
    img = Image(block, rng)
    b = block
    big = block == 32
    cases = []

    def add(*args, **kw):
        kw.setdefault("gap", rng.choice([0, 0, 0, 1, 5, 20]))
        kw.setdefault("core", len(cases) % 2 if big else 0)
        cases.append(make_case(img, *args, **kw))

    add(MAX, 0, 0, b + b // 4, 3, "rand")
    add(MAX, 0, 1, b, 2, "masked")
    add(SUM, 0, 1, 2 * b + 6, 4, "masked", "gaps")
    add(SUM, 0, 0, b, 2, "rand")
    add(SUMSQ, 0, 0, b + 1, 5, "extreme")
    add(SUMSQ, 0, 1, b // 2, 3, "extreme_masked")
    add(SUMSQ, 0, 1, 2 * b, 3, "extreme_masked", "interleaved")
    add(MAX, 0, 0, 1, 7, "rand")
    add(SUM, 0, 0, 1, 7, "rand")
    add(SUMSQ, 0, 1, 1, 6, "extreme_masked")
    add(MAX, 1, 0, 1, 5, "fi32")
    add(MAX, 1, 0, b + b // 2 + 1, 2, "fi32", "gaps")
    add(MAX, 1, 1, 3, 4, "fi32_masked")
    add(MAX, 1, 0, 2 * b, 2 if big else 1, "fi32_masked", "interleaved")
    for rows in (2, 3, 5, 9):
        add(rng.choice([SUM, SUMSQ]), 0, rng.randint(0, 1), rows, 6, "masked")
    if big:
        add(SUM, 0, 1, 3, 128, "masked")
        add(MAX, 0, 1, 2, 128, "masked")
    add(SUMSQ, 0, 0, b if big else 1, 128, "extreme")
    add(SUM, 0, 0, 20 * b + 3 if big else 5 * b + 3, 1, "rand")
    # Rate: one full group of many blocks with no other traffic
    add(SUM, 0, 0, b, 40 if big else 16, "rand", flags=2, gap=4)
    add(MAX, 1, 0, b, 6 if big else 3, "fi32", flags=2, gap=4)
    if big:
        # Rate over four row groups: a 128 x 128 tile
        add(MAX, 0, 0, 4 * b, 4, "rand", flags=2, gap=4)
        add(SUM, 0, 0, 4 * b, 4, "rand", flags=2, gap=4)
    if big:
        # Rate with both cores: two commands given together
        add(MAX, 0, 0, b, 8, "rand", flags=4, gap=4, core=0)
        add(SUM, 0, 1, b, 8, "masked", gap=0, core=1)
    # Aborts in the middle of a command and near its start
    add(SUMSQ, 0, 0, 3 * b, 12 if big else 8, "rand", flags=1, gap=3, abort_delay=300)
    add(MAX, 1, 0, 2 * b if big else b, 6 if big else 2, "fi32", flags=1, gap=3,
        abort_delay=5)
    add(SUM, 0, 0, 2 * b + 1, 4, "rand", flags=1, gap=2, abort_delay=150)
    # Back to back after the aborts
    add(MAX, 0, 1, b - 1, 2, "masked", gap=0)
    add(SUM, 0, 1, b + 2, 2, "masked", gap=0)
    return img, cases


def write_files(out_dir, block, seed):
    img, cases = build_cases(block, seed)
    print(f"gen_red_vectors: {img.next} input and {img.size - img.out_next} output words "
          f"of {img.size} at BLOCK = {block}")
    digits = 2 * block
    with open(os.path.join(out_dir, f"mem_{block}.hex"), "w") as f:
        for w in img.words:
            f.write(f"{w:0{digits}x}\n")
    lines = [len(cases)]
    for c in cases:
        lines += c["dw"]
        lines += [c["flags"], c["abort_delay"], len(c["vector"])]
        for addr, lanes in c["vector"]:
            lines.append(addr)
            lines += lanes
    with open(os.path.join(out_dir, f"cmds_{block}.hex"), "w") as f:
        for v in lines:
            f.write(f"{v & 0xFFFFFFFF:08x}\n")
    return len(cases)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for block in (32, 8):
        count = write_files(args.out, block, args.seed + block)
        print(f"gen_red_vectors: {count} commands at BLOCK = {block}")


if __name__ == "__main__":
    main()
