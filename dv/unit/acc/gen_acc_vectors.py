#!/usr/bin/env python3
# ============================================================================
# gen_acc_vectors.py  Accumulator and requantizer test vectors
# ============================================================================
"""Writes the tile vectors of the accumulator testbench.

Every expected value comes from the reference model (cprmodel.formats).
The file holds 32-bit words, one a line, in the layout below.

  BLOCK
  number of tiles
  per tile:
    header 0   rows [31:24], lanes [23:16], K steps [15:8], out_fmt [7:6],
               masked [5], last_tile [4], tag [3:0]
    header 1   rate tile [0] (driven without random stalls and timed),
               init [2:1] (0 zero, 1 causal, 2 partial sum), in0_stat [3],
               causal diagonal [15:8] (signed)
    stimulus   K x rows x BLOCK words, exponent [30:21], dot product [20:0]
    preload    rows x BLOCK FI32 words, the partial sum (init 2 only)
    FI32       rows x BLOCK words, the final accumulator values
    exponents  BLOCK / 4 words, the MXINT8 exponent word
    elements   rows x BLOCK / 4 words, the MXINT8 row words

Lanes at and above the tile's lane count get random products, and their
expected value is zero, because the drain clears them.

A causal tile starts lane l of row r at the mask code where
(in0_stat ? r - l : l - r) > diagonal, the rule of the tile descriptor that
follows from section 5.6 of the specification, and at zero elsewhere. A
preload tile starts from its partial sum. Every K step then adds to the
running value (cprmodel.formats.acc_step).
"""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from cprmodel.formats import (  # noqa: E402
    FI32_MASK, FI32_MAX_NEG, FI32_MAX_POS, FI32_ZERO, acc_step, fi32_is_normalized,
    fi32_pack, fi32_unpack, requant_block)

OUT_MXINT8, OUT_FI32, OUT_NONE = 0, 1, 2
INIT_ZERO, INIT_CAUSAL, INIT_PSUM = 0, 1, 2
# Sums of two operand exponents X + A, each from -143 to 129
EXP_MIN_PRODUCT, EXP_MAX_PRODUCT = -286, 258

# Product exponents at and around the ends of the range and of FI32
EDGE_EXPS = [-286, -285, -270, -257, -129, 127, 128, 200, 257, 258]


# ----------------------------------------------------------------------------
# Build geometry
# ----------------------------------------------------------------------------

class Build:
    def __init__(self, block):
        self.block = block
        self.dot_w = 16 + (block - 1).bit_length()
        self.dot_min = -(1 << (self.dot_w - 1))
        self.dot_max = (1 << (self.dot_w - 1)) - 1
        # Largest magnitude an exact block dot product can reach
        self.dot_peak = block * 128 * 128


# ----------------------------------------------------------------------------
# Lane sequences: K block products (s, e) for one accumulator lane
# ----------------------------------------------------------------------------

def clamp_exp(e):
    return max(EXP_MIN_PRODUCT, min(EXP_MAX_PRODUCT, e))


def rand_dot(rng, b):
    pick = rng.random()
    if pick < 0.08:
        return 0
    if pick < 0.25:
        return rng.choice([1, -1, 2, -3, b.dot_peak, -b.dot_peak, b.dot_max,
                           b.dot_min, 1 << 17, -(1 << 17)])
    if pick < 0.45:
        return rng.randint(-256, 256)
    return rng.randint(-b.dot_peak, b.dot_peak)


def rand_exp(rng):
    pick = rng.random()
    if pick < 0.6:
        return rng.randint(-40, 40)
    return rng.randint(EXP_MIN_PRODUCT, EXP_MAX_PRODUCT)


def running_after(seq, start=None):
    """Final value of a lane; start is the initial value, None for zero."""
    value = FI32_ZERO if start is None else start
    for step, (s, e) in enumerate(seq):
        value = acc_step(value, s, e, step == 0 and start is None)
    return value


def causal_masked(tile, r, lane):
    offset = r - lane if tile.in0_stat else lane - r
    return offset > tile.diag


def start_value(tile, r, lane):
    if tile.init == INIT_CAUSAL:
        return FI32_MASK if causal_masked(tile, r, lane) else FI32_ZERO
    if tile.init == INIT_PSUM:
        return tile.psum[r][lane]
    return None


def seq_random(rng, b, k):
    base = rand_exp(rng)
    seq = []
    for _ in range(k):
        e = clamp_exp(base + rng.randint(-30, 30)) if rng.random() < 0.7 else rand_exp(rng)
        seq.append((rand_dot(rng, b), e))
    return seq


def seq_gap_large_first(rng, b, k):
    e = rng.randint(-100, 200)
    seq = [(rng.choice([1, -1]) * rng.randint(1 << 10, b.dot_peak), e)]
    for _ in range(k - 1):
        seq.append((rand_dot(rng, b), clamp_exp(e - rng.randint(25, 80))))
    return seq


def seq_gap_small_first(rng, b, k):
    e = rng.randint(-150, 150)
    seq = [(rand_dot(rng, b), e)]
    for _ in range(k - 1):
        e = clamp_exp(e + rng.randint(25, 80))
        seq.append((rng.choice([1, -1]) * rng.randint(1 << 10, b.dot_peak), e))
    return seq


def seq_gap_edge(rng, b, k):
    # Gaps from 20 to 30 bits, where the smaller operand lands on the
    # guard, round and sticky positions
    e = rng.randint(-60, 60)
    seq = [(rng.choice([1, -1]) * rng.randint(1 << 15, b.dot_peak), e)]
    for _ in range(k - 1):
        small = rng.choice([1, -1, 2, -2, 3, -3, rng.randint(-64, 64)])
        seq.append((small, clamp_exp(e - rng.randint(20, 30))))
    return seq


def seq_cancel(rng, b, k):
    s = max(rand_dot(rng, b), b.dot_min + 1) or 1
    e = rand_exp(rng)
    seq = [(s, e), (-s, e)]
    for _ in range(k - 2):
        seq.append(rng.choice([(0, e), (s, e), (rand_dot(rng, b), rand_exp(rng))]))
    return seq[:k]


def seq_cancel_partial(rng, b, k):
    # Cancel all but a few units of the first product
    s = rng.randint(1 << 12, b.dot_peak) * rng.choice([1, -1])
    e = rng.randint(-200, 200)
    seq = [(s, e), (-s + rng.randint(-3, 3), e)]
    while len(seq) < k:
        seq.append((rng.randint(-4, 4), clamp_exp(e + rng.randint(-30, 2))))
    return seq[:k]


def seq_mask_edge(rng, b, k):
    # Sums that would round to F = -2^23 at E = 127 (the mask code), or
    # beyond the largest positive value
    top = b.dot_peak
    shift = top.bit_length() - 1
    e = 150 - shift
    choice = rng.randrange(4)
    if choice == 0:
        seq = [(-top, e - 1), (-top, e - 1)]
    elif choice == 1:
        seq = [(-top, e), (rng.randint(1, 1 << 10), rng.randint(60, 110))]
    elif choice == 2:
        seq = [(top, e - 1), (top - 1, e - 1)]
    else:
        seq = [(-top, e - 1), (-(top - 1), e - 1), (-rng.randint(1, 8), e - 20)]
    while len(seq) < k:
        seq.append((rng.choice([-1, 1, 0]) * rng.randint(0, 1 << 8), rng.randint(80, 140)))
    return seq[:k]


def seq_max_blocks(rng, b, k):
    # Blocks of -128 elements at the largest product exponent
    sign = rng.choice([1, -1])
    return [(sign * b.dot_peak, EXP_MAX_PRODUCT) for _ in range(k)]


def seq_underflow(rng, b, k):
    seq = []
    for _ in range(k):
        seq.append((rand_dot(rng, b), rng.randint(EXP_MIN_PRODUCT, -120)))
    return seq


def seq_tie(rng, b, k):
    # An odd or even running fraction plus exactly half a unit, or one and
    # a half units, of its last place
    s = rng.choice([1, -1]) * rng.randint(1 << 17, b.dot_peak)
    e = rng.randint(-100, 100)
    seq = [(s, e)]
    while len(seq) < k:
        frac, exp = fi32_unpack(running_after(seq))
        if frac == 0:
            seq.append((rand_dot(rng, b), e))
            continue
        seq.append((rng.choice([1, -1, 3, -3, 5, -5]), clamp_exp(exp - 1)))
    return seq


# ----------------------------------------------------------------------------
# Partial sums
# ----------------------------------------------------------------------------

def rand_fi32(rng):
    """A normalized FI32 value, the mask code, or one at the range ends."""
    pick = rng.random()
    if pick < 0.06:
        return FI32_MASK
    if pick < 0.10:
        return FI32_ZERO
    if pick < 0.18:
        return rng.choice([FI32_MAX_POS, FI32_MAX_NEG, fi32_pack(-(1 << 23), 126),
                           fi32_pack((1 << 23) - 1, 126), fi32_pack(1 << 22, 127)])
    if pick < 0.24:
        return fi32_pack(rng.randint(-(1 << 23), (1 << 23) - 1) or 1, -128)
    exp = rng.randint(-40, 40) if rng.random() < 0.6 else rng.randint(-127, 126)
    if rng.random() < 0.1:
        frac = -(1 << 23)
    else:
        frac = rng.randint(1 << 22, (1 << 23) - 1) * rng.choice([1, -1])
    return fi32_pack(frac, exp)


def psum_for(rng, b, seq):
    """A partial sum for one lane, chosen against its block products so
    that the corner cases of the add meet the preloaded value."""
    s0, e0 = seq[0]
    pick = rng.random()
    if pick < 0.25:
        # Exponent gap beyond 24 bits on either side
        shift = (abs(s0) or 1).bit_length() + rng.randint(25, 60)
        exp = max(-128, min(126, e0 + shift if rng.random() < 0.5 else e0 - shift))
        return fi32_pack(rng.randint(1 << 22, (1 << 23) - 1) * rng.choice([1, -1]), exp)
    if pick < 0.35:
        # Cancellation against the first product
        value = running_after([(-s0, e0)]) if s0 != b.dot_min else FI32_ZERO
        return value if value != FI32_MASK else FI32_ZERO
    return rand_fi32(rng)


# ----------------------------------------------------------------------------
# Product exponents at the range ends
# ----------------------------------------------------------------------------

def edge_dots(b):
    return [1, -1, b.dot_max, b.dot_min]


def edge_running():
    """Running values of both signs at E = -128, small and large E, zero
    and the mask code."""
    values = [FI32_ZERO, FI32_MASK, FI32_MAX_POS, FI32_MAX_NEG]
    for frac in (1, -1, 3 << 20, -(3 << 20), (1 << 23) - 1, -(1 << 23)):
        values.append(fi32_pack(frac, -128))
    for exp in (-127, -100, -20, 0, 100, 126, 127):
        values.append(fi32_pack((1 << 22) + 5, exp))
        values.append(fi32_pack(-(1 << 23), exp) if exp < 127 else fi32_pack(-(1 << 22) - 5, exp))
    assert all(v == FI32_MASK or fi32_is_normalized(v) for v in values)
    return values


def edge_cases(b):
    """Every edge product against every running value."""
    return [(start, s, e) for start in edge_running() for e in EDGE_EXPS
            for s in edge_dots(b)]


def edge_tiles(rng, b, next_tag):
    """Preload tiles that add one edge product to each running value, and
    zero-init tiles whose first and later steps take edge products."""
    tiles = []
    cases = edge_cases(b)
    per_tile = b.block * b.block
    for first in range(0, len(cases), per_tile):
        chunk = cases[first:first + per_tile]
        chunk += [rng.choice(cases) for _ in range(per_tile - len(chunk))]
        k = rng.choice([1, 2])
        t = Tile(b.block, b.block, k, rng.choice([OUT_MXINT8, OUT_FI32]), rng.random() < 0.5,
                 True, next_tag(), init=INIT_PSUM)
        t.seqs = []
        t.psum = []
        for r in range(b.block):
            row = chunk[r * b.block:(r + 1) * b.block]
            t.psum.append([start for start, _, _ in row])
            t.seqs.append([[(s, e)] + [(rng.choice(edge_dots(b)), rng.choice(EDGE_EXPS))
                                       for _ in range(k - 1)] for _, s, e in row])
        tiles.append(t)

    products = [(s, e) for e in EDGE_EXPS for s in edge_dots(b)]
    pairs = [(p, q) for p in products for q in products]
    rng.shuffle(pairs)
    for first in range(0, min(len(pairs), 2 * per_tile), per_tile):
        chunk = pairs[first:first + per_tile]
        chunk += [rng.choice(pairs) for _ in range(per_tile - len(chunk))]
        t = Tile(b.block, b.block, 2, rng.choice([OUT_MXINT8, OUT_FI32]), rng.random() < 0.5,
                 True, next_tag())
        t.seqs = [[list(pair) for pair in chunk[r * b.block:(r + 1) * b.block]]
                  for r in range(b.block)]
        tiles.append(t)
    return tiles


SCENARIOS = [seq_random, seq_gap_large_first, seq_gap_small_first, seq_gap_edge,
             seq_cancel, seq_cancel_partial, seq_mask_edge, seq_max_blocks,
             seq_underflow, seq_tie]


# ----------------------------------------------------------------------------
# Tiles
# ----------------------------------------------------------------------------

class Tile:
    def __init__(self, rows, lanes, k, fmt, masked, last_tile, tag, rate=False,
                 init=INIT_ZERO, in0_stat=0, diag=0):
        self.rows, self.lanes, self.k = rows, lanes, k
        self.fmt, self.masked, self.last_tile, self.tag = fmt, masked, last_tile, tag
        self.rate = rate
        self.init, self.in0_stat, self.diag = init, in0_stat, diag
        self.seqs = None
        self.psum = None


def fill_tile(rng, b, tile, scenarios, row_scenario=None):
    tile.seqs = []
    for r in range(tile.rows):
        row = []
        pool = scenarios
        if row_scenario is not None:
            pool = [row_scenario(rng, r)]
        for _ in range(b.block):
            row.append(rng.choice(pool)(rng, b, tile.k))
        tile.seqs.append(row)
    if tile.init == INIT_PSUM:
        tile.psum = [[psum_for(rng, b, tile.seqs[r][lane]) for lane in range(b.block)]
                     for r in range(tile.rows)]
        for row in tile.psum:
            for value in row:
                assert value == FI32_MASK or fi32_is_normalized(value)


def tile_words(b, tile):
    words = []
    head = ((tile.rows << 24) | (tile.lanes << 16) | (tile.k << 8) | (tile.fmt << 6)
            | (int(tile.masked) << 5) | (int(tile.last_tile) << 4) | tile.tag)
    words.append((head, f"tile rows {tile.rows} lanes {tile.lanes} k {tile.k} "
                        f"fmt {tile.fmt} masked {int(tile.masked)} "
                        f"last {int(tile.last_tile)} tag {tile.tag}"))
    assert -128 <= tile.diag <= 127
    words.append((int(tile.rate) | (tile.init << 1) | (tile.in0_stat << 3)
                  | ((tile.diag & 0xFF) << 8),
                  f"{'rate' if tile.rate else 'random'} init {tile.init} "
                  f"in0_stat {tile.in0_stat} diag {tile.diag}"))

    for step in range(tile.k):
        for r in range(tile.rows):
            for lane in range(b.block):
                s, e = tile.seqs[r][lane][step]
                assert b.dot_min <= s <= b.dot_max
                assert EXP_MIN_PRODUCT <= e <= EXP_MAX_PRODUCT
                words.append((((e & 0x3FF) << 21) | (s & 0x1FFFFF), None))

    if tile.init == INIT_PSUM:
        for r in range(tile.rows):
            words.extend((v, None) for v in tile.psum[r])

    finals = []
    for r in range(tile.rows):
        row = []
        for lane in range(b.block):
            value = FI32_ZERO
            if lane < tile.lanes:
                value = running_after(tile.seqs[r][lane], start_value(tile, r, lane))
            assert tile.init != INIT_ZERO or value != FI32_MASK
            row.append(value)
        finals.append(row)
        words.extend((v, None) for v in row)

    exps = [0x80] * b.block
    rows_elems = []
    for r in range(tile.rows):
        block_exp, elems = requant_block(finals[r], tile.masked)
        exps[r] = block_exp & 0xFF
        rows_elems.append([m & 0xFF for m in elems])
    words.extend((pack_bytes(exps[i:i + 4]), None) for i in range(0, b.block, 4))
    for elems in rows_elems:
        words.extend((pack_bytes(elems[i:i + 4]), None) for i in range(0, b.block, 4))
    return words


def pack_bytes(values):
    word = 0
    for i, v in enumerate(values):
        word |= v << (8 * i)
    return word


def make_tiles(rng, b, count):
    tiles = []
    tag = 0

    def next_tag():
        nonlocal tag
        tag = (tag + 1) % 16
        return tag

    # Rate tiles: full tiles at K = 2, back to back
    for fmt in (OUT_MXINT8, OUT_MXINT8, OUT_MXINT8, OUT_MXINT8, OUT_FI32, OUT_FI32):
        t = Tile(b.block, b.block, 2, fmt, False, True, next_tag(), rate=True)
        fill_tile(rng, b, t, [seq_random])
        tiles.append(t)

    # One tile per corner scenario, every lane of it
    for scenario in SCENARIOS[1:]:
        t = Tile(b.block, b.block, rng.choice([2, 3]), rng.choice([OUT_MXINT8, OUT_FI32]),
                 rng.random() < 0.5, True, next_tag())
        fill_tile(rng, b, t, [scenario])
        tiles.append(t)

    # Requantizer rows: all zero, huge exponents, mixed ranges
    t = Tile(b.block, b.block, 2, OUT_MXINT8, True, True, next_tag())
    fill_tile(rng, b, t, SCENARIOS, row_scenario=lambda rng_, r: (
        seq_cancel if r % 4 == 0 else seq_max_blocks if r % 4 == 1 else
        seq_mask_edge if r % 4 == 2 else seq_random))
    tiles.append(t)

    # Short tiles that need revisit bubbles, partial tiles
    for rows in (1, 2, 3, 4, 5):
        t = Tile(rows, rng.randint(1, b.block), rng.randint(2, 4),
                 rng.choice([OUT_MXINT8, OUT_FI32, OUT_NONE]), rng.random() < 0.3,
                 rng.random() < 0.7, next_tag())
        fill_tile(rng, b, t, SCENARIOS)
        tiles.append(t)

    # Causal tiles in both orientations: the first token (only key 0 is
    # valid in row 0), rows masked throughout, and tiles across the diagonal
    causal_diags = [(0, 0), (1, 0), (0, -5), (1, -3), (0, -b.block), (1, b.block - 1),
                    (0, rng.randint(-b.block + 1, b.block - 2)),
                    (1, rng.randint(-b.block + 1, b.block - 2))]
    for n, (in0_stat, diag) in enumerate(causal_diags):
        scenario = SCENARIOS[n % len(SCENARIOS)]
        t = Tile(b.block if n % 3 else rng.randint(1, b.block), b.block if n % 2 else
                 rng.randint(1, b.block), rng.choice([1, 2, 3]),
                 rng.choice([OUT_MXINT8, OUT_FI32]), rng.random() < 0.5, rng.random() < 0.6,
                 next_tag(), init=INIT_CAUSAL, in0_stat=in0_stat, diag=diag)
        fill_tile(rng, b, t, [scenario, seq_random])
        tiles.append(t)

    # Preload tiles, one per corner scenario, then mixed
    for n, scenario in enumerate(SCENARIOS + [None, None]):
        pool = SCENARIOS if scenario is None else [scenario]
        t = Tile(b.block if n % 3 else rng.randint(1, b.block), b.block if n % 2 else
                 rng.randint(1, b.block), rng.choice([1, 2, 3, 4]),
                 rng.choice([OUT_MXINT8, OUT_FI32, OUT_NONE]), rng.random() < 0.5,
                 rng.random() < 0.6, next_tag(), init=INIT_PSUM)
        fill_tile(rng, b, t, pool)
        tiles.append(t)

    tiles += edge_tiles(rng, b, next_tag)

    # Random tiles of a multi-tile command, then single tiles
    while len(tiles) < count:
        rows = b.block if rng.random() < 0.4 else rng.randint(1, b.block)
        lanes = b.block if rng.random() < 0.6 else rng.randint(1, b.block)
        fmt = rng.choice([OUT_MXINT8, OUT_MXINT8, OUT_FI32, OUT_NONE])
        init = rng.choice([INIT_ZERO, INIT_ZERO, INIT_CAUSAL, INIT_PSUM])
        t = Tile(rows, lanes, rng.randint(1, 4), fmt, rng.random() < 0.3,
                 rng.random() < 0.4, next_tag(), init=init, in0_stat=rng.randint(0, 1),
                 diag=rng.randint(-b.block, b.block - 1) if init == INIT_CAUSAL else 0)
        fill_tile(rng, b, t, SCENARIOS)
        tiles.append(t)
    tiles[-1].last_tile = True
    return tiles


def write_file(path, b, tiles, seed):
    lines = [f"// Generated by dv/unit/acc/gen_acc_vectors.py (BLOCK {b.block}, seed {seed})"]
    lines.append(f"{b.block:08x}")
    lines.append(f"{len(tiles):08x}")
    for t in tiles:
        for word, note in tile_words(b, t):
            if note is not None:
                lines.append(f"{word:08x} // {note}")
            else:
                lines.append(f"{word:08x}")
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tests", "cases", "acc"))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    for block, count in ((32, 63), (8, 127)):
        rng = random.Random(args.seed * 1000 + block)
        b = Build(block)
        tiles = make_tiles(rng, b, count)
        write_file(os.path.join(args.out, f"acc_b{block}.hex"), b, tiles, args.seed)


if __name__ == "__main__":
    main()
