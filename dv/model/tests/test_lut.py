# ============================================================================
# test_lut.py  Table engine specials, monotonicity and error
# ============================================================================

import math
import sys
from dataclasses import replace
from pathlib import Path

import pytest

from cprmodel import lut
from cprmodel.formats import (FI32_MASK, FI32_MAX_NEG, FI32_MAX_POS, FI32_ZERO,
                              fi32_is_normalized, fi32_round, fi32_to_float)
from cprmodel.lut import (FUNC_EXP, FUNC_RECIP, FUNC_RSQRT, FUNC_SILU, FUNCTIONS,
                          SHAPES, interpolate, load_tables, lut_eval, to_fi32)

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import gen_tables  # noqa: E402

TABLES = load_tables()


def run(func, x):
    return fi32_to_float(lut_eval(func, to_fi32(x), TABLES))


def close(got, want, limit=5e-3):
    return abs(got - want) <= limit * abs(want)


# ----------------------------------------------------------------------------
# Table image
# ----------------------------------------------------------------------------

def test_committed_tables_are_generator_output():
    assert lut.TABLE_FILE.read_text() == gen_tables.build()


def test_image_round_trip_and_word_counts():
    text = lut.TABLE_FILE.read_text()
    assert lut.write_image(TABLES, gen_tables.HEADER) == text
    for func in FUNCTIONS:
        items = lut.pack_items(func, TABLES[func])
        assert len(items) == SHAPES[func].items
        assert lut.unpack_items(func, items) == TABLES[func]
    assert [lut.table_words(f) for f in FUNCTIONS] == [1, 1, 2, 6]
    assert [lut.table_words(f, block=8) for f in FUNCTIONS] == [3, 4, 6, 24]


def test_reduced_block_image_reads_the_same_tables():
    text = lut.write_image(TABLES, gen_tables.HEADER, block=8)
    assert lut.read_image(text, block=8) == TABLES


# ----------------------------------------------------------------------------
# Special inputs
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("func, want", [(FUNC_EXP, FI32_ZERO), (FUNC_RECIP, FI32_MASK),
                                        (FUNC_RSQRT, FI32_MASK), (FUNC_SILU, FI32_MASK)])
def test_mask(func, want):
    assert lut_eval(func, FI32_MASK, TABLES) == want


@pytest.mark.parametrize("func, want", [(FUNC_EXP, fi32_round(1, 0)),
                                        (FUNC_RECIP, FI32_MAX_POS),
                                        (FUNC_RSQRT, FI32_MAX_POS),
                                        (FUNC_SILU, FI32_ZERO)])
def test_zero(func, want):
    assert lut_eval(func, FI32_ZERO, TABLES) == want
    for exp in (-128, -1, 8, 127):
        assert lut_eval(func, (exp & 0xFF) << 24, TABLES) == want


@pytest.mark.parametrize("func, word, want", [
    (FUNC_EXP, FI32_MAX_POS, FI32_MAX_POS),
    (FUNC_EXP, FI32_MAX_NEG, FI32_ZERO),
    (FUNC_RECIP, FI32_MAX_POS, FI32_ZERO),
    (FUNC_RECIP, FI32_MAX_NEG, FI32_ZERO),
    (FUNC_RSQRT, FI32_MAX_NEG, FI32_ZERO),
    (FUNC_SILU, FI32_MAX_POS, FI32_MAX_POS),
    (FUNC_SILU, FI32_MAX_NEG, FI32_ZERO),
])
def test_saturated_inputs(func, word, want):
    assert lut_eval(func, word, TABLES) == want


def test_rsqrt_of_largest():
    x = fi32_to_float(FI32_MAX_POS)
    assert close(fi32_to_float(lut_eval(FUNC_RSQRT, FI32_MAX_POS, TABLES)), x ** -0.5)


@pytest.mark.parametrize("x", [-1e-30, -0.5, -3.0, -1e6])
def test_rsqrt_of_negative_is_zero(x):
    assert lut_eval(FUNC_RSQRT, to_fi32(x), TABLES) == FI32_ZERO


@pytest.mark.parametrize("k", [-128, -60, -17, -1, 0, 1, 5, 17, 60, 126])
def test_exact_powers_of_two(k):
    assert lut_eval(FUNC_RECIP, fi32_round(1, k), TABLES) == fi32_round(1, -k)
    assert lut_eval(FUNC_RECIP, fi32_round(-1, k), TABLES) == fi32_round(-1, -k)
    if k % 2 == 0:
        assert lut_eval(FUNC_RSQRT, fi32_round(1, k), TABLES) == fi32_round(1, -k // 2)


@pytest.mark.parametrize("x", [0.5, 3.0, 40.0, 100.0, -20.0, -60.0, -80.0])
def test_exp_outside_range(x):
    assert close(run(FUNC_EXP, x), math.exp(x))


@pytest.mark.parametrize("x, want", [(105.0, FI32_MAX_POS), (1e9, FI32_MAX_POS),
                                     (-90.0, FI32_ZERO), (-1e9, FI32_ZERO)])
def test_exp_overflow_and_underflow(x, want):
    assert lut_eval(FUNC_EXP, to_fi32(x), TABLES) == want


@pytest.mark.parametrize("x", [3e-30, 1e-7, 7e5, 3e20, -2e-9, -5e12])
def test_recip_outside_range(x):
    assert close(run(FUNC_RECIP, x), 1.0 / x)


@pytest.mark.parametrize("x", [3e-30, 1e-7, 7e5, 3e20])
def test_rsqrt_outside_range(x):
    assert close(run(FUNC_RSQRT, x), x ** -0.5)


@pytest.mark.parametrize("x", [8.0, 9.5, 1e6])
def test_silu_above_range_is_identity(x):
    assert lut_eval(FUNC_SILU, to_fi32(x), TABLES) == to_fi32(x)


@pytest.mark.parametrize("x", [-8.0001, -20.0, -1e6])
def test_silu_below_range_is_zero(x):
    assert lut_eval(FUNC_SILU, to_fi32(x), TABLES) == FI32_ZERO


@pytest.mark.parametrize("frac", [1, 3, 0x1234, -1, -0x7FFF])
def test_unnormalized_fractions_at_lowest_exponent(frac):
    word = ((-128 & 0xFF) << 24) | (frac & 0xFFFFFF)
    x = math.ldexp(frac, -128)
    assert close(fi32_to_float(lut_eval(FUNC_RECIP, word, TABLES)), 1.0 / x)
    assert close(fi32_to_float(lut_eval(FUNC_EXP, word, TABLES)), 1.0)
    silu = fi32_to_float(lut_eval(FUNC_SILU, word, TABLES))
    assert abs(silu - x / 2) <= math.ldexp(1, -128) + 5e-3 * abs(x / 2)
    if frac > 0:
        assert close(fi32_to_float(lut_eval(FUNC_RSQRT, word, TABLES)), x ** -0.5)


# ----------------------------------------------------------------------------
# Monotonicity over every reduced input
# ----------------------------------------------------------------------------

# SiLU multiplies x by a sigmoid that is constant over each 2^-12 step of x,
# so below -1.28 the product can rise within a step by up to 2^-12 / |x|.
SILU_STEP_BACK = 2e-4


def table_values(func):
    return [interpolate(func, TABLES[func], u) for u in range(1 << 16)]


@pytest.mark.parametrize("func", FUNCTIONS, ids=[lut.NAMES[f] for f in FUNCTIONS])
def test_table_values_fit_16_bits(func):
    assert all(0 < m <= 0xFFFF for m, _ in table_values(func))


def test_exp_table_rises_through_the_wrap():
    values = [m for m, _ in table_values(FUNC_EXP)]
    assert all(a <= b for a, b in zip(values, values[1:]))
    assert values[-1] <= 2 * values[0]


def test_recip_table_falls_through_the_wrap():
    values = [m for m, _ in table_values(FUNC_RECIP)]
    assert all(a >= b for a, b in zip(values, values[1:]))
    assert values[-1] >= values[0] / 2


def test_rsqrt_table_falls_across_both_halves():
    values = [m for m, _ in table_values(FUNC_RSQRT)]
    assert all(a >= b for a, b in zip(values, values[1:]))
    assert values[-1] >= values[0] / 2


def test_silu_sigmoid_table_rises():
    values = [m * 2.0 ** -s for m, s in table_values(FUNC_SILU)]
    assert all(a <= b for a, b in zip(values, values[1:]))


@pytest.mark.parametrize("func, low, high, rising", [
    (FUNC_EXP, -16.0, 0.0, True), (FUNC_EXP, -90.0, 105.0, True),
    (FUNC_RECIP, 2.0 ** -16, 2.0 ** 16, False), (FUNC_RSQRT, 2.0 ** -16, 2.0 ** 16, False),
    (FUNC_SILU, 0.0, 8.0, True)])
def test_outputs_monotonic(func, low, high, rising):
    xs = sorted(lut.sample(func, 20000, seed=3).tolist()
                + [low + (high - low) * i / 20000 for i in range(20001)])
    ys = [run(func, x) for x in xs if low <= x <= high]
    pairs = list(zip(ys, ys[1:]))
    assert all(a <= b for a, b in pairs) if rising else all(a >= b for a, b in pairs)


def test_silu_below_its_minimum_falls_within_a_step():
    xs = [-8.0 + 6.7 * i / 100000 for i in range(100001)]
    ys = [run(FUNC_SILU, x) for x in xs]
    lowest = ys[0]
    worst = 0.0
    for y in ys[1:]:
        worst = max(worst, (y - lowest) / abs(y))
        lowest = min(lowest, y)
    assert worst < SILU_STEP_BACK


# ----------------------------------------------------------------------------
# Error against float64
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("func", FUNCTIONS, ids=[lut.NAMES[f] for f in FUNCTIONS])
def test_mape_below_limit(func):
    mape, _ = lut.measure(func, TABLES)
    assert mape < lut.MAPE_LIMIT


@pytest.mark.parametrize("func", FUNCTIONS, ids=[lut.NAMES[f] for f in FUNCTIONS])
def test_results_normalized(func):
    for x in lut.sample(func, 2000, seed=7):
        assert fi32_is_normalized(lut_eval(func, to_fi32(x), TABLES))


def test_damaged_table_fails_the_limit():
    tables = dict(TABLES)
    table = TABLES[FUNC_RECIP]
    tables[FUNC_RECIP] = replace(table, slope=[0] * len(table.slope))
    mape, _ = lut.measure(FUNC_RECIP, tables, count=5000)
    assert mape >= lut.MAPE_LIMIT
