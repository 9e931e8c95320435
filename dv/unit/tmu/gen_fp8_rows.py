#!/usr/bin/env python3
# ============================================================================
# gen_fp8_rows.py  Model results of V append rows in every format
# ============================================================================
"""Writes the model's V append results for a set of single rows.

Each row is appended by cprmodel.tmu.append_value at BLOCK of 32 and of 8
(the first eight older elements), in all four pairs of source and
destination formats. The testbench checks its reference package against
these results and then runs the same rows through the tensor unit.
"""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from cprmodel.tmu import append_value  # noqa: E402

DEFAULT_OUT = os.path.join(ROOT, "dv", "tests", "cases", "tmu_fp8_rows", "tmu_fp8_rows.svh")
FORMATS = [(0, 0), (0, 1), (1, 0), (1, 1)]
WIDE = 32
NARROW = 8


def pack(codes):
    word = 0
    for i, code in enumerate(codes):
        word |= (code & 0xFF) << (8 * i)
    return word


def run_row(row, block):
    """Appends one token into row 0 of a tile; returns (exponent, row word)."""
    old = row["old"][:block]
    image = [row["e_src"] & 0xFF, row["token"] & 0xFF, row["e_old"] & 0xFF, pack(old)]
    append_value(image, 0, 2, 0, row["pos"], 1, block, bool(row["src_fp8"]),
                 bool(row["dst_fp8"]))
    return image[2] & 0xFF, image[3]


# ----------------------------------------------------------------------------
# Rows
# ----------------------------------------------------------------------------

def rows_for(rng, random_rows):
    rows = []

    def add(e_old, old, e_src, token, pos, formats=FORMATS):
        for src_fp8, dst_fp8 in formats:
            rows.append(dict(src_fp8=src_fp8, dst_fp8=dst_fp8, e_old=e_old, old=list(old),
                             e_src=e_src, token=token, pos=pos))

    small = [(0x30 + i) & 0xFF for i in range(WIDE)]

    # A token beyond the block's range raises its exponent
    add(0, small, 4, 0x7E, 3)
    add(-3, [37 - i for i in range(WIDE)], 2, 100, 5)

    # Older elements all zero, 0x80 among them for MXFP8
    add(5, [0] * WIDE, 3, 0x3A, 1)
    add(-128, [0x80 if i % 3 else 0 for i in range(WIDE)], -2, 0xC5, 6, [(0, 1), (1, 1)])
    add(-128, [0] * WIDE, 127, 0x01, 0)

    # Exponents at the edges of the FI32 conversion
    for e_old in (-128, -120, -119, 127):
        for e_src in (-128, -120, -119, 127):
            add(e_old, [rng.randrange(256) for _ in range(WIDE)], e_src,
                rng.randrange(256), rng.randrange(NARROW))

    # Older elements rounded twice: 2.5 x 2^-128 first becomes 2 x 2^-128,
    # a tie for the step of 2^-126 at X = -117
    add(-120, [0x05] * WIDE, -115, 64, 2, [(0, 1)])
    add(-120, [0x05, 0x85, 0x06, 0x07, 0x03, 0x0D, 0x8B, 0x01] * 4, -110, 0x40, 7, [(1, 1)])
    add(-128, [0x30 + i for i in range(WIDE)], -117, 0x7E, 4, [(0, 1), (1, 1)])
    # The older maximum in the lowest normal binade, with significands of
    # 1.875 and 1.75, where the significand decides X
    for top in (0x0F, 0x0E, 0x8F):
        older = [top] + [0x03, 0x01, 0x00] * 10 + [0x02]
        add(0, older, 0, 0x01, 5, [(0, 1), (1, 1)])
        add(-122, older, -122, 0x01, 5, [(1, 1)])

    # Every E4M3 code among the older elements
    for first in range(0, 256, WIDE):
        add(0, list(range(first, first + WIDE)), -20, 0x12, 0, [(0, 1), (1, 1)])
        add(-125, list(range(first, first + WIDE)), -118, 0x44, 3, [(0, 1), (1, 1)])

    # Block maxima of 1.8125 and 1.9 x 2^b, and the largest tokens
    for token in (116, 122, -116, 127, -128):
        add(-6, small, 0, token & 0xFF, 1, [(0, 1)])
    for token in (0x7F, 0xFF, 0x80, 0x77, 0x7E):
        add(-6, small, 0, token, 2, [(1, 0), (1, 1)])
    add(127, [rng.randrange(256) for _ in range(WIDE)], 127, 0x7E, 0, [(1, 0), (1, 1)])
    add(127, [0x7F, 0xFF, 0x80, 0x00] * 8, 120, 0x7F, 5, [(1, 1), (0, 1)])

    # Random rows
    exps = (-128, -125, -120, -119, -118, -5, -1, 0, 3, 120, 127)
    for _ in range(random_rows):
        add(rng.choice(exps), [rng.randrange(256) for _ in range(WIDE)], rng.choice(exps),
            rng.randrange(256), rng.randrange(NARROW))
    return rows


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------

def table(name, kind, values):
    lines = [f"  localparam {kind} {name} [MODEL_ROWS] = '{{"]
    lines += [f"    {v}," for v in values[:-1]] + [f"    {values[-1]}", "  };"]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=DEFAULT_OUT)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--random", type=int, default=4, help="random rows in each format pair")
    args = parser.parse_args()

    rows = rows_for(random.Random(args.seed), args.random)
    wide = [run_row(r, WIDE) for r in rows]
    narrow = [run_row(r, NARROW) for r in rows]

    def byte(v):
        return f"8'h{v & 0xFF:02x}"

    out = [
        "// " + "=" * 76,
        "// tmu_fp8_rows.svh  Model results of V append rows",
        "// " + "=" * 76,
        "// Generated by dv/unit/tmu/gen_fp8_rows.py from the reference model.",
        "// Do not edit; run the script again after a change to the model.",
        "",
        f"  localparam int MODEL_ROWS = {len(rows)};",
        "",
    ]
    out += table("MODEL_SRC_FP8", "bit", [str(r["src_fp8"]) for r in rows])
    out += table("MODEL_DST_FP8", "bit", [str(r["dst_fp8"]) for r in rows])
    out += table("MODEL_POS", "int", [str(r["pos"]) for r in rows])
    out += table("MODEL_SRC_EXP", "logic [7:0]", [byte(r["e_src"]) for r in rows])
    out += table("MODEL_TOKEN", "logic [7:0]", [byte(r["token"]) for r in rows])
    out += table("MODEL_OLD_EXP", "logic [7:0]", [byte(r["e_old"]) for r in rows])
    out += table("MODEL_OLD", "logic [255:0]", [f"256'h{pack(r['old']):064x}" for r in rows])
    out += table("MODEL_EXP_32", "logic [7:0]", [byte(e) for e, _ in wide])
    out += table("MODEL_ROW_32", "logic [255:0]", [f"256'h{w:064x}" for _, w in wide])
    out += table("MODEL_EXP_8", "logic [7:0]", [byte(e) for e, _ in narrow])
    out += table("MODEL_ROW_8", "logic [63:0]", [f"64'h{w:016x}" for _, w in narrow])

    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    with open(args.out, "w") as f:
        f.write("\n".join(out) + "\n")
    print(f"{len(rows)} rows written to {args.out}")


if __name__ == "__main__":
    main()
