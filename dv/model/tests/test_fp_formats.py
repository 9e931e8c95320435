# ============================================================================
# test_fp_formats.py  E4M3 and E2M1 elements, grid rounding, MXFP8 requant
# ============================================================================

import random
from fractions import Fraction

import pytest

from cprmodel.formats import (FI32_MASK, FI32_MAX_NEG, FI32_MAX_POS, FI32_ZERO,
                              acc_step, e2m1_units, e4m3_units, fi32_pack, fi32_round,
                              fp4_grid_block, fp4_to_fi32, fp8_grid_block, fp8_to_fi32,
                              requant_fp8_block, requant_fp8_exact)
from fp_reference import (E2M1_TABLE, TWO, binade, e4m3_exact, grid_round,
                          requant_reference)
from reference import encode, value


# ----------------------------------------------------------------------------
# Element decode
# ----------------------------------------------------------------------------

def test_e4m3_every_code():
    for code in range(256):
        assert Fraction(e4m3_units(code), 512) == e4m3_exact(code), hex(code)
    assert e4m3_units(0x7F) == e4m3_units(0x7E) == 448 * 512
    assert e4m3_units(0xFF) == -448 * 512
    assert e4m3_units(0x00) == e4m3_units(0x80) == 0
    assert e4m3_units(0x01) == 1


def test_e2m1_every_code():
    for code in range(16):
        magnitude = E2M1_TABLE[code % 8]
        expected = -magnitude if code >= 8 else magnitude
        assert Fraction(e2m1_units(code), 2) == Fraction(expected), code
        sign, exp, mant = code >> 3, (code >> 1) & 3, code & 1
        fields = (mant / 2 if exp == 0 else (1 + mant / 2) * 2.0 ** (exp - 1))
        assert e2m1_units(code) / 2 == (-fields if sign else fields)


@pytest.mark.parametrize("x", [-128, -120, -119, -9, 0, 5, 119, 127])
def test_fp8_to_fi32_every_code(x):
    for code in range(256):
        expected = encode(e4m3_exact(code) * TWO ** x)
        assert fp8_to_fi32(code, x) == expected
        if code != 0xFF:
            assert fp8_to_fi32(code, x, masked=True) == expected
    assert fp8_to_fi32(0xFF, x, masked=True) == FI32_MASK
    assert fp8_to_fi32(0x80, x) == FI32_ZERO


def test_fp8_to_fi32_exact_above_lowest_exponents():
    for x in (-119, 0, 127):
        for code in range(256):
            assert value(fp8_to_fi32(code, x)) == e4m3_exact(code) * TWO ** x


@pytest.mark.parametrize("x", [-128, -127, 0, 127])
def test_fp4_to_fi32_every_code(x):
    for code in range(16):
        assert fp4_to_fi32(code, x) == encode(Fraction(e2m1_units(code), 2) * TWO ** x)
        if x > -128:
            assert value(fp4_to_fi32(code, x)) == Fraction(e2m1_units(code), 2) * TWO ** x


# ----------------------------------------------------------------------------
# Grid rounding at the array edge
# ----------------------------------------------------------------------------

def test_fp8_grid_every_code_at_every_maximum():
    seen = set()
    for top in range(1, 128):
        top_value = e4m3_exact(top)
        kmax = binade(top_value)
        seen.add(kmax)
        step = TWO ** (kmax - 6)
        for code in range(256):
            v = e4m3_exact(code)
            if abs(v) > top_value:
                continue
            for block, at in (([top, code], 1), ([code, top ^ 0x80], 0)):
                elems, adjust = fp8_grid_block(block)
                assert adjust == kmax - 6
                assert all(-120 <= m <= 120 for m in elems)
                got = elems[at] * step
                if v == 0 or binade(v) >= kmax - 3 or kmax <= -3:
                    assert got == v, (hex(top), hex(code))
                else:
                    assert abs(got - v) <= step / 2
                    assert got == round(v / step) * step
    assert seen == set(range(-9, 9))


def test_fp8_grid_largest_element_exact_and_adjustment_range():
    adjustments = set()
    for top in range(1, 256):
        if top == 0x80:
            continue
        elems, adjust = fp8_grid_block([top, 0, 0, 0])
        adjustments.add(adjust)
        assert elems[0] * TWO ** adjust == e4m3_exact(top)
        assert 64 <= abs(elems[0]) <= 127
    assert adjustments == set(range(-15, 3))
    assert fp8_grid_block([0x00, 0x80] * 4) == ([0] * 8, 0)


def test_fp8_grid_ties_to_even():
    # 448 sets a step of 4: 2, 6 and 10 are ties
    elems, adjust = fp8_grid_block([0x7E, 0x40, 0x4C, 0x52, 0xC0, 0xCC])
    assert adjust == 2
    assert elems == [112, 0, 2, 2, 0, -2]


def test_fp4_grid_every_code():
    for code in range(16):
        elems, adjust = fp4_grid_block([code])
        assert adjust == -1
        assert -16 <= elems[0] <= 15
        assert Fraction(elems[0]) / 2 == Fraction(e2m1_units(code), 2)
    assert sorted({abs(fp4_grid_block([c])[0][0]) for c in range(16)}) == \
        [0, 1, 2, 3, 4, 6, 8, 12]


def test_fp8_pair_rounds_away_small_product():
    q = [0x7E, 0x30] + [0] * 30
    k = [0x00, 0x7E] + [0] * 30
    exact = sum(e4m3_exact(a) * e4m3_exact(b) for a, b in zip(q, k))
    assert exact == 224
    qi, qa = fp8_grid_block(q)
    ki, ka = fp8_grid_block(k)
    assert (qa, ka) == (2, 2)
    assert qi[:2] == [112, 0] and ki[:2] == [0, 112]
    total = sum(a * b for a, b in zip(qi, ki))
    assert acc_step(FI32_ZERO, total, 0 + qa + 0 + ka, True) == FI32_ZERO


# ----------------------------------------------------------------------------
# Requantization to MXFP8
# ----------------------------------------------------------------------------

def decode_block(x, codes):
    return [e4m3_exact(c) * TWO ** x for c in codes]


@pytest.mark.parametrize("significand", ["1.75", "1.8125", "1.9", "1.99"])
def test_requant_maxima_never_saturate(significand):
    # X follows by hand: up to 464 at X = p - 8 the maximum rounds to 448
    shift = {"1.75": 8, "1.8125": 8, "1.9": 7, "1.99": 7}[significand]
    for p in list(range(-106, -96)) + list(range(-8, 9)) + list(range(120, 137)):
        frac = int(Fraction(significand) * 2 ** 22)
        for sign in (1, -1):
            top = fi32_pack(sign * frac, p - 22)
            x, codes = requant_fp8_block([top, FI32_ZERO])
            expected_x = min(max(p - shift, -128), 127)
            assert x == expected_x
            reference_x, rounded = requant_reference([value(top), Fraction(0)])
            assert x == reference_x
            assert decode_block(x, codes)[0] == rounded[0] * TWO ** x
            if p - shift <= 127:
                assert grid_round(value(top) / TWO ** x) <= 448
            if -128 < x <= 127 and p - shift <= 127:
                assert grid_round(value(top) / TWO ** (x - 1)) > 448
            assert codes[1] == 0x00


def test_requant_exponent_from_significand():
    # X is b - 8 up to a significand of 1.8125 and b - 7 above it
    edge = 0x740000
    for frac in list(range(edge - 40, edge + 40)) + [1 << 22, (1 << 23) - 1, 0x700000]:
        for exp in (-100, -22, 0, 100):
            for sign in (1, -1):
                x, _ = requant_fp8_block([fi32_pack(sign * frac, exp)])
                b = exp + 22
                expected = b - 8 if Fraction(frac, 1 << 22) <= Fraction(29, 16) else b - 7
                assert x == min(max(expected, -128), 127)


def test_requant_explicit_maxima():
    def at(significand, p=0):
        return requant_fp8_block([fi32_round(int(Fraction(significand) * 2 ** 22), p - 22)])
    assert at("1.75") == (-8, [0x7E])
    assert at("1.8125") == (-8, [0x7E])
    assert at("1.9") == (-7, [0x77])
    assert at("1.99") == (-7, [0x78])
    assert at("1.75", 20) == (12, [0x7E])


@pytest.mark.parametrize("seed", range(3))
def test_requant_random_blocks(seed):
    rng = random.Random(300 + seed)
    for _ in range(150):
        size = rng.choice([8, 32])
        top_exp = rng.choice([rng.randint(-140, 140), rng.randint(-10, 10)])
        words = []
        for _ in range(size):
            pick = rng.random()
            if pick < 0.1:
                words.append(FI32_MASK)
            elif pick < 0.2:
                words.append(FI32_ZERO)
            else:
                words.append(fi32_round(rng.randint(-(1 << 23), 1 << 23),
                                        top_exp - rng.randint(0, 20)))
        x, codes = requant_fp8_block(words)
        exact = [None if w == FI32_MASK else value(w) for w in words]
        reference_x, rounded = requant_reference(exact)
        assert x == reference_x
        for w, code, r in zip(words, codes, rounded or [None] * size):
            assert code not in (0x7F, 0x80)
            if w == FI32_MASK:
                assert code == 0xFF
            elif rounded is None:
                assert code == 0x00
            else:
                assert e4m3_exact(code) == r


def test_requant_zero_mask_and_saturation():
    assert requant_fp8_block([FI32_ZERO] * 4) == (-128, [0] * 4)
    assert requant_fp8_block([FI32_MASK] * 4) == (-128, [0xFF] * 4)
    assert requant_fp8_block([FI32_MASK, FI32_ZERO]) == (-128, [0xFF, 0x00])
    # A tiny negative value rounds to 0x00, never to negative zero
    x, codes = requant_fp8_block([fi32_round(448, 0), fi32_round(-1, -20)])
    assert (x, codes) == (0, [0x7E, 0x00])
    # Saturation happens only where X stops at 127
    x, codes = requant_fp8_block([FI32_MAX_POS, FI32_MAX_NEG, fi32_round(1, 127)])
    assert (x, codes) == (127, [0x7E, 0xFE, 0x38])
    # The mask code stays out of the maximum
    x, codes = requant_fp8_block([FI32_MASK, fi32_round(3, 0)])
    assert (x, codes) == (-7, [0xFF, 0x7C])


def test_requant_round_trip_every_code():
    special = {0x7F: 0x7E, 0xFF: 0xFE, 0x80: 0x00}
    for x in (-119, -50, 0, 60, 127):
        codes = list(range(256))
        words = [fi32_round(448, x)] + [fp8_to_fi32(c, x) for c in codes]
        got_x, got = requant_fp8_block(words)
        assert got_x == x
        assert got[1:] == [special.get(c, c) for c in codes]


def test_requant_round_trip_as_block_maximum():
    # A maximum of the top binade above 232 keeps its X; below that X is
    # lowered until it is, or stops at -128.
    for code in range(256):
        if code in (0x7F, 0xFF, 0x80, 0x00):
            continue
        if abs(e4m3_exact(code)) > 232:
            for x in (-128, -3, 127):
                assert requant_fp8_block([fp8_to_fi32(code, x)]) == (x, [code])
        units = e4m3_units(code)
        assert requant_fp8_exact([(units, -128 - 9), (0, 0)]) == (-128, [code, 0])
