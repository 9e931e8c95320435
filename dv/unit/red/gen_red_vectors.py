#!/usr/bin/env python3
# ============================================================================
# gen_red_vectors.py  Reduction channel test vectors
# ============================================================================
"""Writes the gbuf image, the REDUCE commands and their expected vectors.

The results follow the Cupar-NPU Interface Specification, section 5.8, with
the rounding of section 3.2 taken from the reference model
(cprmodel.formats.fi32_round). MXFP8 results are those of the model's
REDUCE (cprmodel.red). At BLOCK = 32 the commands name core 0 and core 1 in
turn. The cases come in two parts, each with its own gbuf image: the MXINT8
and FI32 part and the MXFP8 part (suffix _fp8), which mixes in a few MXINT8
and FI32 commands. Two files are written for each part and build size
(BLOCK of 32 and 8):

  mem_<B><suffix>.hex   the gbuf image, one word a line, from address 0
  cmds_<B><suffix>.hex  32-bit words, one a line:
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
    E4M3_MASK, FI32_MASK, FI32_MAX_NEG, FI32_MAX_POS, e4m3_units, fi32_pack, fi32_round,
    fi32_unpack, fp8_grid_block, rne_shift)
from cprmodel.red import reduce_rows  # noqa: E402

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


# MXFP8 block exponents: the edges of exact conversion (3.5) and of the FI32
# range, and ordinary values
FP8_EDGE_EXPS = (-128, -120, -119, 127)


def pick_fp8_exp(rng):
    r = rng.random()
    if r < 0.3:
        return rng.choice(FP8_EDGE_EXPS)
    if r < 0.4:
        return rng.choice([-127, -126, -121, -118, -117, -110, 120, 125, 126])
    if r < 0.5:
        return rng.randint(-128, 127)
    return rng.randint(-6, 6)


def fp8_code(rng, binade_field, sign=None):
    """A code of exponent field binade_field, random mantissa and sign."""
    if sign is None:
        sign = rng.getrandbits(1)
    return (sign << 7) | (binade_field << 3) | rng.randint(0, 7)


class CodeDeck:
    """Every E4M3 code in a shuffled order, drawn in turn and dealt again."""

    def __init__(self, rng):
        self.rng = rng
        self.cards = []

    def deal(self):
        self.cards = list(range(256))
        self.rng.shuffle(self.cards)

    def draw(self):
        if not self.cards:
            self.deal()
        return self.cards.pop()


FP8_EDGE_CODES = (0x00, 0x80, 0x01, 0x81, 0x07, 0x87, 0x08, 0x88, 0x38, 0xB8,
                  0x7E, 0xFE, 0x7F, 0xFF)


def fp8_row(rng, deck, block, style, masked_row):
    if masked_row:
        return [E4M3_MASK] * block
    if style == "fp8_masked" and rng.random() < 0.3:
        return [E4M3_MASK if rng.random() < 0.25 else deck.draw() for _ in range(block)]
    r = rng.random()
    if r < 0.35:
        return [deck.draw() for _ in range(block)]
    if r < 0.45:
        # A few binades: every element exact on the grid
        top = rng.randint(3, 15)
        return [fp8_code(rng, rng.randint(top - 3, top)) for _ in range(block)]
    if r < 0.65:
        # One large element and small ones, which the grid rounds or drops.
        # Odd multiples of half a grid step land on ties.
        top = rng.randint(9, 15)
        row = [fp8_code(rng, rng.randint(0, top - 4)) if rng.random() < 0.7
               else rng.choice([0x01, 0x81, 0x02, 0x03, 0x05, 0x83]) for _ in range(block)]
        row[rng.randrange(block)] = fp8_code(rng, top)
        ties = [(top - 7, 0), (top - 6, 4), (top - 5, 2), (top - 5, 6), (top - 4, 1)]
        for field, mant in rng.sample(ties, 2):
            if field >= 1:
                row[rng.randrange(block)] = (rng.getrandbits(1) << 7) | (field << 3) | mant
        return row
    if r < 0.75:
        return [rng.choice(FP8_EDGE_CODES) for _ in range(block)]
    if r < 0.85:
        # Subnormals and zeros only
        return [rng.choice([0x00, 0x80]) | rng.randint(0, 7) for _ in range(block)]
    if r < 0.9:
        return [rng.choice([0x00, 0x80]) for _ in range(block)]
    return [rng.randint(0, 255) for _ in range(block)]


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
# What the MXFP8 cases reach
# ----------------------------------------------------------------------------

def new_fp8_seen():
    return {"codes": {}, "exps": {}, "masked_row": set(), "dropped": set(), "rounded": set(),
            "tie": set()}


def note_fp8_case(seen, kind, masked, data):
    codes = seen["codes"].setdefault((kind, masked), set())
    exps = seen["exps"].setdefault(kind, set())
    for blocks in data:
        if masked and all(c == E4M3_MASK for _, row in blocks for c in row):
            seen["masked_row"].add(kind)
        for x, row in blocks:
            codes.update(row)
            live = [c for c in row if not (masked and c == E4M3_MASK)]
            units = [e4m3_units(c) for c in live]
            if any(units):
                exps.add(x)
            if not live:
                continue
            ints, adjust = fp8_grid_block(live)
            step = -9 - adjust
            for u, n in zip(units, ints):
                if u and n == 0:
                    seen["dropped"].add(kind)
                if n << -step != u if step < 0 else n != u << step:
                    seen["rounded"].add(kind)
                if step < 0 and (2 * u) % (1 << -step) == 0 and (u % (1 << -step)) != 0 and \
                        rne_shift(u, step) != (u >> -step) + 1:
                    seen["tie"].add(kind)


def check_fp8_seen(seen):
    """Every MXFP8 kind, masked and not, meets the codes and edges it must."""
    missing = []
    for kind in (MAX, SUM, SUMSQ):
        for masked in (0, 1):
            codes = seen["codes"].get((kind, masked), set())
            if len(codes) != 256:
                missing.append(f"kind {kind} masked {masked}: {256 - len(codes)} codes")
        for x in FP8_EDGE_EXPS:
            if x not in seen["exps"].get(kind, set()):
                missing.append(f"kind {kind}: exponent {x}")
        if kind not in seen["masked_row"]:
            missing.append(f"kind {kind}: fully masked row")
        if kind != MAX:
            for what in ("dropped", "rounded", "tie"):
                if kind not in seen[what]:
                    missing.append(f"kind {kind}: no {what} grid element")
    if missing:
        sys.exit("gen_red_vectors: the MXFP8 cases miss " + ", ".join(missing))


# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------

def make_case(img, kind, fi32, masked, rows, blocks, style, layout="plain",
              flags=0, gap=0, abort_delay=0, core=0, fp8=False, deck=None, seen=None):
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
    if style in ("masked", "extreme_masked", "fi32_masked", "fp8_masked"):
        masked_rows = {r for r in range(rows) if rng.random() < 0.15}
    if style == "fp8_masked":
        # At least one fully masked row
        masked_rows.add(rng.randrange(rows))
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
            elif fp8:
                if g == 0 and k == 0:
                    deck.deal()
                exps = [rng.randint(-128, 127) for _ in range(block)]
                for r in range(rg):
                    row = g * block + r
                    codes = fp8_row(rng, deck, block, style, row in masked_rows)
                    exps[r] = pick_fp8_exp(rng)
                    data[row].append((exps[r], codes))
                    img.words[at + 1 + r] = pack_bytes(codes, 8)
                img.words[at] = pack_bytes(exps, 8)
            else:
                exps = [rng.randint(-128, 127) for _ in range(block)]
                for r in range(rg):
                    row = g * block + r
                    elems = mx_row(rng, block, style, row in masked_rows)
                    exps[r] = pick_exp(rng, style)
                    data[row].append((exps[r], elems))
                    img.words[at + 1 + r] = pack_bytes(elems, 8)
                img.words[at] = pack_bytes(exps, 8)

    fields = {"kind": kind, "in_fi32": fi32, "in_fp8": int(fp8), "in_masked": masked,
              "rows": rows, "blocks": blocks, "in_base": base, "in_pitch_k": pitch_k,
              "in_pitch_g": pitch_g}
    if fp8:
        results = reduce_rows(img.words, fields, block)
        if seen is not None:
            note_fp8_case(seen, kind, masked, data)
    else:
        results = [row_result(kind, fi32, masked, data[r]) for r in range(rows)]
    nwords = (rows + img.lanes - 1) // img.lanes
    out = img.take_out(nwords)
    vector = []
    for w in range(nwords):
        lanes = [results[w * img.lanes + l] if w * img.lanes + l < rows else 0
                 for l in range(img.lanes)]
        vector.append((out + w, lanes))

    dw = [0] * 16
    dw[0] = 0x05 | (core << 8) | (kind << 9) | (fi32 << 11) | (masked << 12) | (int(fp8) << 15)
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


def build_fp8_cases(block, seed):
    rng = random.Random(seed)
    img = Image(block, rng)
    deck = CodeDeck(rng)
    seen = new_fp8_seen()
    b = block
    big = block == 32
    cases = []

    def add(*args, **kw):
        kw.setdefault("gap", rng.choice([0, 0, 0, 1, 5, 20]))
        kw.setdefault("core", len(cases) % 2 if big else 0)
        cases.append(make_case(img, *args, fp8=True, deck=deck, seen=seen, **kw))

    def add_int(*args, **kw):
        kw.setdefault("gap", 0)
        kw.setdefault("core", len(cases) % 2 if big else 0)
        cases.append(make_case(img, *args, **kw))

    # Each kind, masked and not, over enough rows to deal every code
    rows, blocks = (b + 5, 3) if big else (2 * b + 3, 8)
    add(MAX, 0, 0, rows, blocks, "fp8")
    add(MAX, 0, 1, rows, blocks, "fp8_masked", "gaps")
    add_int(MAX, 1, 0, 3, 2, "fi32")
    add(SUM, 0, 0, rows, blocks, "fp8")
    add(SUM, 0, 1, rows, blocks, "fp8_masked", "interleaved")
    add_int(SUM, 0, 1, b, 2, "masked")
    add(SUMSQ, 0, 0, rows, blocks, "fp8", "gaps")
    add(SUMSQ, 0, 1, rows, blocks, "fp8_masked")
    add_int(SUMSQ, 0, 0, b // 2, 2, "extreme")
    # Short tiles, a lone row and a long row
    for kind in (MAX, SUM, SUMSQ):
        add(kind, 0, rng.randint(0, 1), rng.choice([1, 2, 3, 5]), 6, "fp8_masked")
    add(SUM, 0, 1, 1, 40 if big else 20, "fp8_masked")
    # Rate: one full group with no other traffic
    add(SUM, 0, 0, b, 16 if big else 8, "fp8", flags=2, gap=4)
    add(MAX, 0, 1, b, 8 if big else 4, "fp8_masked", flags=2, gap=4)
    # Abort, and back to back after it
    add(SUMSQ, 0, 1, 2 * b, 6 if big else 4, "fp8_masked", flags=1, gap=3, abort_delay=120)
    add(MAX, 0, 1, b - 1, 2, "fp8_masked", gap=0)
    add_int(MAX, 0, 0, b, 2, "rand")
    add(SUMSQ, 0, 0, b + 2, 2, "fp8", gap=0)
    check_fp8_seen(seen)
    return img, cases


def write_files(out_dir, block, img, cases, suffix=""):
    print(f"gen_red_vectors: {img.next} input and {img.size - img.out_next} output words "
          f"of {img.size} at BLOCK = {block}{suffix}")
    digits = 2 * block
    with open(os.path.join(out_dir, f"mem_{block}{suffix}.hex"), "w") as f:
        for w in img.words:
            f.write(f"{w:0{digits}x}\n")
    lines = [len(cases)]
    for c in cases:
        lines += c["dw"]
        lines += [c["flags"], c["abort_delay"], len(c["vector"])]
        for addr, lanes in c["vector"]:
            lines.append(addr)
            lines += lanes
    with open(os.path.join(out_dir, f"cmds_{block}{suffix}.hex"), "w") as f:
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
        count = write_files(args.out, block, *build_cases(block, args.seed + block))
        count_fp8 = write_files(args.out, block, *build_fp8_cases(block, args.seed + 100 + block),
                                suffix="_fp8")
        print(f"gen_red_vectors: {count} and {count_fp8} commands at BLOCK = {block}")


if __name__ == "__main__":
    main()
