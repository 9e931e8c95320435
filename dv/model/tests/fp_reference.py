# ============================================================================
# fp_reference.py  Independent E4M3, E2M1 and MXFP8 rules with fractions
# ============================================================================

import bisect
import math
from fractions import Fraction

from reference import encode, value

TWO = Fraction(2)
E2M1_TABLE = [0, 0.5, 1, 1.5, 2, 3, 4, 6]


# ----------------------------------------------------------------------------
# Element values
# ----------------------------------------------------------------------------

def e4m3_float(code):
    """E4M3 value from its bit fields in float arithmetic."""
    if code == 0x7F:
        return 448.0
    if code == 0xFF:
        return -448.0
    sign = -1.0 if code >= 128 else 1.0
    exp = (code // 8) % 16
    mant = code % 8
    if exp == 0:
        return sign * (mant / 8.0) * 2.0 ** -6
    return sign * (1.0 + mant / 8.0) * 2.0 ** (exp - 7)


def e4m3_exact(code):
    return Fraction(e4m3_float(code))


def e2m1_exact(code):
    magnitude = Fraction(E2M1_TABLE[code % 8])
    return -magnitude if code >= 8 else magnitude


def binade(v):
    return math.frexp(abs(v))[1] - 1


# ----------------------------------------------------------------------------
# E4M3 grid and MXFP8 requantization
# ----------------------------------------------------------------------------

def grid_values():
    """Every non-negative value of the E4M3 grid with its mantissa bits, the grid
    continued above 448 so that a rounding past 448 is seen."""
    values = [(Fraction(m, 8) * TWO ** -6, m) for m in range(8)]
    for exp in range(-6, 12):
        values += [((1 + Fraction(m, 8)) * TWO ** exp, m) for m in range(8)]
    return values


GRID = grid_values()
GRID_KEYS = [g for g, _ in GRID]


def grid_round(v):
    """|v| rounded to the nearest grid value, ties to the even mantissa."""
    target = abs(v)
    at = bisect.bisect_left(GRID_KEYS, target)
    near = GRID[max(at - 1, 0):at + 1]
    return min(near, key=lambda g: (abs(g[0] - target), g[1] % 2))[0]


def requant_reference(values):
    """X and rounded element values of a block of exact Fractions (None masked).

    The rounded list is None for a block with nothing to scale.
    """
    live = [abs(v) for v in values if v is not None and v != 0]
    if not live:
        return -128, None
    top = max(live)
    # Below this X the maximum is at least 1024
    x = min(max(math.frexp(top)[1] - 12, -128), 127)
    while x < 127 and grid_round(top / TWO ** x) > 448:
        x += 1
    rounded = []
    for v in values:
        if v is None:
            rounded.append(None)
            continue
        r = min(grid_round(v / TWO ** x), Fraction(448))
        rounded.append(-r if v < 0 else r)
    return x, rounded


def check_fp8_block(x, codes, values):
    """Asserts that (x, codes) is the MXFP8 requantization of values."""
    ref_x, rounded = requant_reference(values)
    assert x == ref_x
    for code, v, r in zip(codes, values, rounded or [None] * len(values)):
        assert code not in (0x7F, 0x80)
        if v is None:
            assert code == 0xFF
        elif rounded is None:
            assert code == 0x00
        else:
            assert e4m3_exact(code) == r


def fi32_exact(word):
    """Exact value of an FI32 word, None for the mask code."""
    return None if word == 0x7F800000 else value(word)


# ----------------------------------------------------------------------------
# MXINT8 requantization
# ----------------------------------------------------------------------------

def fi32_exponent(word):
    return ((word >> 24) & 0xFF) - (256 if word >> 31 else 0)


def int8_requant_reference(values, masked_out=False):
    """(exponent, elements) of MXINT8 requantization of exact values (None masked)."""
    words = [None if v is None else encode(v) for v in values]
    exps = [fi32_exponent(w) for w in words if w]
    if not exps:
        return -128, [-128 if w is None else 0 for w in words]
    block_exp = min(max(exps) + 16, 127)
    low = -127 if masked_out else -128
    elems = [-128 if w is None else max(low, min(127, round(value(w) / TWO ** block_exp)))
             for w in words]
    return block_exp, elems


# ----------------------------------------------------------------------------
# Blocks at the array edge
# ----------------------------------------------------------------------------

def array_block_reference(kind, elements, x):
    """(integers, operand exponent) of a stored block; kind is int, fp8 or fp4."""
    if kind == "int":
        return list(elements), x
    if kind == "fp4":
        return [int(2 * e2m1_exact(c)) for c in elements], x - 1
    values = [e4m3_exact(c) for c in elements]
    live = [v for v in values if v != 0]
    if not live:
        return [0] * len(values), x
    kmax = max(binade(v) for v in live)
    step = TWO ** (kmax - 6)
    return [int(round(v / step)) for v in values], x + kmax - 6
