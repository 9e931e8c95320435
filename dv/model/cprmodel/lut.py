# ============================================================================
# lut.py  Table engine of the function stage, bit-exact
# ============================================================================

import math
from dataclasses import dataclass
from pathlib import Path

import numpy as np

from .formats import (FI32_MASK, FI32_MAX_POS, FI32_ZERO, fi32_round,
                      fi32_to_float, fi32_unpack, sign_extend)

FUNC_EXP = 1
FUNC_RECIP = 2
FUNC_RSQRT = 3
FUNC_SILU = 4
FUNCTIONS = (FUNC_EXP, FUNC_RECIP, FUNC_RSQRT, FUNC_SILU)
NAMES = {FUNC_EXP: "exp", FUNC_RECIP: "recip", FUNC_RSQRT: "rsqrt", FUNC_SILU: "silu"}

U_BITS = 16
LOG2E = round(math.log2(math.e) * (1 << 23))
SILU_POINT = 12

TABLE_FILE = Path(__file__).resolve().parents[1] / "tables" / "cpr_tables.hex"
MAPE_LIMIT = 1e-3


# ----------------------------------------------------------------------------
# Table shapes, fixed in hardware
# ----------------------------------------------------------------------------

@dataclass(frozen=True)
class Shape:
    index_bits: int
    group_bits: int
    sub_bits: int
    slope_shift: int
    residual_shift: int
    scaled: bool

    @property
    def entries(self):
        return 1 << self.index_bits

    @property
    def residuals(self):
        return 1 << (self.group_bits + self.sub_bits)

    @property
    def items(self):
        return self.entries + self.residuals // 4

    @property
    def entry_bits(self):
        return 16 + 12 + (4 if self.scaled else 0)

    @property
    def knots(self):
        return (1 << self.group_bits) * ((1 << self.sub_bits) - 1)

    @property
    def bits(self):
        return self.entries * self.entry_bits + self.knots * 8


SHAPES = {
    FUNC_EXP:   Shape(2, 1, 2, 3, 1, False),
    FUNC_RECIP: Shape(2, 2, 2, 3, 2, False),
    FUNC_RSQRT: Shape(3, 3, 1, 2, 1, False),
    FUNC_SILU:  Shape(4, 4, 3, 5, 6, True),
}

# Exponent added to the table value's scale, so that 1.0 fits 16 bits
SCALE_OFFSET = {FUNC_EXP: 1, FUNC_RECIP: 1, FUNC_RSQRT: 1, FUNC_SILU: 0}


def table_words(func, block=32):
    lanes = block // 4
    return -(-SHAPES[func].items // lanes)


# ----------------------------------------------------------------------------
# Table image
# ----------------------------------------------------------------------------

@dataclass
class Table:
    base: list
    slope: list
    scale: list
    residual: list


def pack_items(func, table):
    shape = SHAPES[func]
    items = []
    for base, slope, scale in zip(table.base, table.slope, table.scale):
        items.append((base & 0xFFFF) | ((slope & 0xFFF) << 16) | ((scale & 0xF) << 28))
    for start in range(0, shape.residuals, 4):
        word = 0
        for lane, value in enumerate(table.residual[start:start + 4]):
            word |= (value & 0xFF) << (8 * lane)
        items.append(word)
    return items


def unpack_items(func, items):
    shape = SHAPES[func]
    entries = items[:shape.entries]
    base = [item & 0xFFFF for item in entries]
    slope = [sign_extend(item >> 16, 12) for item in entries]
    scale = [(item >> 28) & 0xF if shape.scaled else 0 for item in entries]
    residual = []
    for item in items[shape.entries:shape.items]:
        residual += [sign_extend(item >> (8 * lane), 8) for lane in range(4)]
    return Table(base, slope, scale, residual)


def items_to_words(items, block=32):
    lanes = block // 4
    padded = items + [0] * (-len(items) % lanes)
    return [sum(padded[w + lane] << (32 * lane) for lane in range(lanes))
            for w in range(0, len(padded), lanes)]


def words_to_items(words, func, block=32):
    lanes = block // 4
    items = [(word >> (32 * lane)) & 0xFFFFFFFF for word in words for lane in range(lanes)]
    return items[:SHAPES[func].items]


def write_image(tables, header, block=32):
    lines = list(header)
    for func in FUNCTIONS:
        lines.append(f"func {func} {NAMES[func]}")
        for word in items_to_words(pack_items(func, tables[func]), block):
            lines.append(f"{word:0{2 * block}x}")
    return "\n".join(lines) + "\n"


def read_image(text, block=32):
    words = {}
    func = None
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("func "):
            func = int(line.split()[1])
            words[func] = []
            continue
        words[func].append(int(line, 16))
    tables = {}
    for func in FUNCTIONS:
        if len(words.get(func, [])) != table_words(func, block):
            raise ValueError(f"table {NAMES[func]} needs {table_words(func, block)} words")
        tables[func] = unpack_items(func, words_to_items(words[func], func, block))
    return tables


def load_tables(path=TABLE_FILE):
    return read_image(Path(path).read_text())


# ----------------------------------------------------------------------------
# Interpolation
# ----------------------------------------------------------------------------

def interpolate(func, table, u):
    """Table value m x 2^-(16 + scale) at the 16-bit reduced input u."""
    shape = SHAPES[func]
    t_bits = U_BITS - shape.index_bits
    w_bits = t_bits - shape.sub_bits
    index = u >> t_bits
    t = u & ((1 << t_bits) - 1)

    # Residual knots of the cell, zero at both ends of the segment
    cell = t >> w_bits
    w = t & ((1 << w_bits) - 1)
    row = (index >> (shape.index_bits - shape.group_bits)) << shape.sub_bits
    left = table.residual[row + cell] if cell else 0
    right = table.residual[row + cell + 1] if cell + 1 < (1 << shape.sub_bits) else 0

    # One rounding of line and residual together keeps the value monotonic
    line = (table.slope[index] * t) << shape.slope_shift
    curve = ((left << w_bits) + (right - left) * w) << (shape.residual_shift + shape.sub_bits)
    value = table.base[index] + ((line + curve + (1 << (t_bits - 1))) >> t_bits)
    return value, table.scale[index]


# ----------------------------------------------------------------------------
# Range reduction per function
# ----------------------------------------------------------------------------

def lut_exp(table, frac, exp):
    if frac != 0 and exp >= 8:
        return FI32_MAX_POS if frac > 0 else FI32_ZERO

    # x log2(e) in fixed point with 16 fraction bits, rounded down
    y = (frac * LOG2E) >> min(max(7 - exp, 0), 47)
    whole = y >> U_BITS
    if whole > 150:
        return FI32_MAX_POS
    if whole < -154:
        return FI32_ZERO
    value, scale = interpolate(FUNC_EXP, table, y & 0xFFFF)
    return fi32_round(value, whole + SCALE_OFFSET[FUNC_EXP] - U_BITS - scale)


def mantissa(frac, exp):
    """|F| x 2^E as (1 + u / 2^16) x 2^e with u truncated to 16 bits."""
    size = abs(frac)
    lead = size.bit_length() - 1
    u = ((size - (1 << lead)) << U_BITS) >> lead
    return u, lead + exp


def lut_recip(table, frac, exp):
    if frac == 0:
        return FI32_MAX_POS
    u, e = mantissa(frac, exp)
    value, scale = interpolate(FUNC_RECIP, table, u)
    sign = -1 if frac < 0 else 1
    return fi32_round(sign * value, -e + SCALE_OFFSET[FUNC_RECIP] - U_BITS - scale)


def lut_rsqrt(table, frac, exp):
    if frac == 0:
        return FI32_MAX_POS
    if frac < 0:
        return FI32_ZERO

    # An odd exponent selects the upper half of the table, 2(1 + u)
    u, e = mantissa(frac, exp)
    value, scale = interpolate(FUNC_RSQRT, table, ((e & 1) << 15) | (u >> 1))
    return fi32_round(value, -(e >> 1) + SCALE_OFFSET[FUNC_RSQRT] - U_BITS - scale)


def lut_silu(table, frac, exp):
    if frac == 0:
        return FI32_ZERO

    # x in fixed point with 12 fraction bits, rounded down
    shift = exp + SILU_POINT
    point = frac << shift if shift >= 0 else frac >> -shift
    if point >= 1 << 15:
        return fi32_round(frac, exp)
    if point < -(1 << 15):
        return FI32_ZERO
    value, scale = interpolate(FUNC_SILU, table, point + (1 << 15))
    return fi32_round(frac * value, exp - U_BITS - scale)


REDUCTIONS = {FUNC_EXP: lut_exp, FUNC_RECIP: lut_recip, FUNC_RSQRT: lut_rsqrt,
              FUNC_SILU: lut_silu}


def lut_eval(func, word, tables):
    word = int(word)
    if word == FI32_MASK:
        return FI32_ZERO if func == FUNC_EXP else FI32_MASK
    frac, exp = fi32_unpack(word)
    return REDUCTIONS[func](tables[func], frac, exp)


# ----------------------------------------------------------------------------
# Error against float64
# ----------------------------------------------------------------------------

RANGES = {
    FUNC_EXP:   (-16.0, 0.0, False),
    FUNC_RECIP: (2.0 ** -16, 2.0 ** 16, True),
    FUNC_RSQRT: (2.0 ** -16, 2.0 ** 16, True),
    FUNC_SILU:  (-8.0, 8.0, False),
}


def to_fi32(x):
    mant, exp = math.frexp(float(x))
    return fi32_round(int(mant * (1 << 53)), exp - 53)


def reference(func, x):
    x = np.asarray(x, dtype=np.float64)
    if func == FUNC_EXP:
        return np.exp(x)
    if func == FUNC_RECIP:
        return 1.0 / x
    if func == FUNC_RSQRT:
        return 1.0 / np.sqrt(x)
    return x / (1.0 + np.exp(-x))


def sample(func, count, seed=1):
    low, high, log_scale = RANGES[func]
    rng = np.random.default_rng(seed)
    points = [rng.uniform(low, high, count)]
    if log_scale:
        points.append(np.exp2(rng.uniform(math.log2(low), math.log2(high), count)))
    return np.concatenate(points)


def measure(func, tables, count=100_000, seed=1):
    """(MAPE, max APE) of the engine over the function's range."""
    words = [to_fi32(x) for x in sample(func, count, seed)]
    inputs = np.array([fi32_to_float(w) for w in words])
    outputs = np.array([fi32_to_float(lut_eval(func, w, tables)) for w in words])
    expected = reference(func, inputs)
    keep = expected != 0
    ape = np.abs(outputs[keep] - expected[keep]) / np.abs(expected[keep])
    return float(ape.mean()), float(ape.max())


def main():
    tables = load_tables()
    failed = False
    print(f"{'function':10s}{'entries':>9s}{'slots':>7s}{'knots':>7s}{'bits':>7s}"
          f"{'MAPE %':>10s}{'max APE %':>11s}")
    for func in FUNCTIONS:
        shape = SHAPES[func]
        mape, worst = measure(func, tables)
        failed |= not mape < MAPE_LIMIT
        print(f"{NAMES[func]:10s}{shape.entries:9d}{shape.residuals:7d}{shape.knots:7d}{shape.bits:7d}"
              f"{100 * mape:10.4f}{100 * worst:11.4f}")
    print(f"{'total':10s}{'':23s}{sum(SHAPES[f].bits for f in FUNCTIONS):7d}")
    print(("FAIL" if failed else "PASS") + f" lut-mape, limit {100 * MAPE_LIMIT:.1f} %")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
