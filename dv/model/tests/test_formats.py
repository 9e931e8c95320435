# ============================================================================
# test_formats.py  FI32 rounding, arithmetic and requantization
# ============================================================================

import random
from fractions import Fraction

import pytest

from cprmodel.formats import (FI32_MASK, FI32_MAX_NEG, FI32_MAX_POS, FI32_ZERO,
                              acc_step, fi32_add, fi32_is_normalized, fi32_mul,
                              fi32_pack, fi32_round, fi32_to_float, fi32_unpack,
                              mx_to_fi32, requant_block)
from reference import encode, value

TWO = Fraction(2)


def random_word(rng):
    choice = rng.random()
    if choice < 0.05:
        return FI32_ZERO
    if choice < 0.1:
        return rng.choice([FI32_MAX_POS, FI32_MAX_NEG])
    exp = rng.choice([rng.randint(-128, 127), rng.randint(-20, 20),
                      rng.choice([-128, 127, 126, -127])])
    return fi32_round(rng.randint(-(1 << 30), 1 << 30), exp)


# ----------------------------------------------------------------------------
# Encodings
# ----------------------------------------------------------------------------

def test_constants():
    assert FI32_MASK == fi32_pack(-(1 << 23), 127)
    assert FI32_MAX_POS == fi32_pack((1 << 23) - 1, 127)
    assert FI32_MAX_NEG == fi32_pack(-((1 << 23) - 1), 127)
    assert FI32_ZERO == 0
    assert fi32_unpack(0xFF800000) == (-(1 << 23), -1)
    assert fi32_unpack(0x80000001) == (1, -128)


def test_round_basic():
    assert fi32_round(1, 0) == fi32_pack(1 << 22, -22)
    assert fi32_round(-1, 0) == fi32_pack(-(1 << 23), -23)
    assert fi32_round(3, 5) == fi32_pack(3 << 21, -16)
    assert fi32_round(0, 100) == FI32_ZERO
    assert fi32_round(1, -200) == FI32_ZERO
    assert fi32_round(1, -150) == FI32_ZERO
    assert fi32_round(3, -130) == fi32_pack(1, -128)
    assert fi32_round(1, -129) == FI32_ZERO
    assert fi32_round(5, -128) == fi32_pack(5, -128)
    assert fi32_to_float(fi32_round(-3, 2)) == -12.0


def test_round_ties_even():
    # 2^24 + 2 needs exponent 1: quotient 2^23 + 1 does not fit, exponent 2
    assert fi32_round((1 << 24) + 2, 0) == fi32_pack(1 << 22, 2)
    # 2^23 + 1 at exponent 1 is 2^22 + 0.5, ties to 2^22
    assert fi32_round((1 << 23) + 1, 0) == fi32_pack(1 << 22, 1)
    # 2^23 + 3 at exponent 1 is 2^22 + 1.5, ties to 2^22 + 2
    assert fi32_round((1 << 23) + 3, 0) == fi32_pack((1 << 22) + 2, 1)


def test_round_negative_half_renormalized():
    # -(2^22 + 0.375) rounds to -2^22 at exponent 0, kept as -2^23 x 2^-1
    word = fi32_round(-((1 << 25) + 3), -3)
    assert word == fi32_pack(-(1 << 23), -1)
    assert fi32_is_normalized(word)


def test_saturation_never_mask():
    assert fi32_round(-(1 << 23), 127) == FI32_MAX_NEG
    assert fi32_round((1 << 23), 127) == FI32_MAX_POS
    assert fi32_round(-(1 << 24) + 1, 126) == FI32_MAX_NEG
    assert fi32_round((1 << 23) - 1, 127) == FI32_MAX_POS
    assert fi32_round(-((1 << 23) - 1), 127) == FI32_MAX_NEG
    assert fi32_add(FI32_MAX_NEG, FI32_MAX_NEG) == FI32_MAX_NEG
    assert fi32_add(FI32_MAX_POS, FI32_MAX_POS) == FI32_MAX_POS
    assert fi32_mul(FI32_MAX_NEG, FI32_MAX_POS) == FI32_MAX_NEG
    # Just below Most negative in magnitude stays exact
    assert fi32_round(-((1 << 23) - 2), 127) == fi32_pack(-((1 << 23) - 2), 127)


# ----------------------------------------------------------------------------
# Add with large exponent gaps
# ----------------------------------------------------------------------------

def test_add_gap_keeps_larger():
    big = fi32_pack((1 << 22) + 1, 0)
    for gap in (25, 30, 60, 128):
        tiny = fi32_pack(1 << 22, -gap)
        assert fi32_add(big, tiny) == big
        assert fi32_add(tiny, big) == big
    assert fi32_add(fi32_pack((1 << 23) - 1, 100), fi32_pack(1 << 22, -128)) == \
        fi32_pack((1 << 23) - 1, 100)


def test_add_tie_boundaries():
    odd = fi32_pack((1 << 22) + 1, 0)
    half = fi32_pack(1 << 22, -23)
    assert fi32_add(odd, half) == fi32_pack((1 << 22) + 2, 0)
    assert fi32_add(odd, fi32_pack(-(1 << 23), -24)) == fi32_pack(1 << 22, 0)
    # Just over the tie rounds up, just under rounds down
    assert fi32_add(odd, fi32_pack(-((1 << 23) - 1), -24)) == fi32_pack((1 << 22) + 1, 0)
    assert fi32_add(odd, fi32_pack(-((1 << 22) + 1), -23)) == fi32_pack(1 << 22, 0)
    top = fi32_pack((1 << 23) - 1, 0)
    assert fi32_add(top, half) == fi32_pack(1 << 22, 1)


# ----------------------------------------------------------------------------
# Mask propagation
# ----------------------------------------------------------------------------

def test_mask_rules():
    one = fi32_round(1, 0)
    assert fi32_add(FI32_MASK, one) == FI32_MASK
    assert fi32_add(FI32_ZERO, FI32_MASK) == FI32_MASK
    assert fi32_mul(FI32_MASK, FI32_ZERO) == FI32_MASK
    assert fi32_mul(FI32_ZERO, FI32_MASK) == FI32_MASK
    assert acc_step(FI32_MASK, 5, 0, False) == FI32_MASK
    assert acc_step(FI32_MASK, 5, 0, True) == fi32_round(5, 0)
    assert mx_to_fi32(-128, 3, masked=True) == FI32_MASK
    assert mx_to_fi32(-128, 3, masked=False) == fi32_round(-128, 3)
    assert mx_to_fi32(-127, 3, masked=True) == fi32_round(-127, 3)


# ----------------------------------------------------------------------------
# Accumulation corners
# ----------------------------------------------------------------------------

def test_acc_largest_exponent_saturates():
    s = (-128) * (-128) * 32
    assert acc_step(FI32_ZERO, s, 254, True) == FI32_MAX_POS
    assert acc_step(FI32_ZERO, -s, 254, True) == FI32_MAX_NEG
    assert acc_step(FI32_MAX_POS, -s, 254, False) == FI32_MAX_NEG
    assert acc_step(FI32_ZERO, 0, 254, True) == FI32_ZERO
    assert acc_step(FI32_ZERO, 0, -256, True) == FI32_ZERO
    assert acc_step(FI32_ZERO, 1, -256, True) == FI32_ZERO


def test_acc_exact_sum():
    acc = acc_step(0, 1000, 3, True)
    acc = acc_step(acc, -3, -40, False)
    assert acc == encode(Fraction(1000 * 8) - Fraction(3, 2 ** 40))
    assert value(acc) == 8000


# ----------------------------------------------------------------------------
# Random sweeps against fractions
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("seed", range(4))
def test_round_sweep(seed):
    rng = random.Random(seed)
    for _ in range(3000):
        num = rng.randint(-(1 << rng.randint(1, 60)), 1 << rng.randint(1, 60))
        exp2 = rng.randint(-300, 280)
        word = fi32_round(num, exp2)
        assert word == encode(Fraction(num) * TWO ** exp2)
        assert word != FI32_MASK
        assert fi32_is_normalized(word)


@pytest.mark.parametrize("seed", range(4))
def test_add_mul_acc_sweep(seed):
    rng = random.Random(100 + seed)
    for _ in range(2000):
        a, b = random_word(rng), random_word(rng)
        total = fi32_add(a, b)
        assert total == encode(value(a) + value(b))
        product = fi32_mul(a, b)
        assert product == encode(value(a) * value(b))
        s = rng.randint(-(1 << 20), (1 << 20) - 1)
        e = rng.randint(-256, 254)
        assert acc_step(a, s, e, False) == encode(value(a) + s * TWO ** e)
        for word in (total, product):
            assert word != FI32_MASK and fi32_is_normalized(word)


# ----------------------------------------------------------------------------
# Requantization
# ----------------------------------------------------------------------------

def test_requant_all_zero_and_masked():
    assert requant_block([0] * 32) == (-128, [0] * 32)
    assert requant_block([FI32_MASK] * 8) == (-128, [-128] * 8)
    assert requant_block([FI32_MASK, 0, FI32_MASK, 0]) == (-128, [-128, 0, -128, 0])


def test_requant_mask_excluded_from_max():
    small = fi32_round(3, 0)
    exp, elems = requant_block([FI32_MASK, small, 0, 0])
    assert exp == fi32_unpack(small)[1] + 16
    assert elems == [-128, 96, 0, 0]


def test_requant_masked_range():
    values = [fi32_round(-128, 0), fi32_round(127, 0), fi32_round(-1, 0), FI32_MASK]
    assert requant_block(values, masked_out=False) == (0, [-128, 127, -1, -128])
    assert requant_block(values, masked_out=True) == (0, [-127, 127, -1, -128])


def test_requant_saturation_and_ties():
    big = fi32_round(64, 0)
    values = [big, fi32_round(5, -1), fi32_round(7, -1), fi32_round(-5, -1),
              fi32_round(-7, -1), fi32_round(1, -1), fi32_round(3, -1), 0]
    exp, elems = requant_block(values)
    assert exp == 0
    assert elems == [64, 2, 4, -2, -4, 0, 2, 0]
    top = fi32_pack((1 << 23) - 1, 0)
    assert requant_block([top]) == (16, [127])
    assert requant_block([fi32_pack(-(1 << 23), 0)]) == (16, [-128])
    assert requant_block([fi32_pack(-(1 << 23), 0)], True) == (16, [-127])
    assert requant_block([fi32_pack((1 << 22) + 1, 127)]) == (127, [127])
    assert requant_block([fi32_pack(-(1 << 22), 127), fi32_pack(-1, 127)]) == (127, [-128, -1])


def test_requant_exponent_cap():
    exp, elems = requant_block([fi32_pack(1 << 22, 120), fi32_pack(1 << 22, 100)])
    assert exp == 127
    assert elems == [127, 0]
    exp, elems = requant_block([fi32_pack(-3, 127), fi32_pack(1 << 22, 100)])
    assert exp == 127
    assert elems == [-3, 0]


def test_round_trip_own_exponent():
    rng = random.Random(7)
    for _ in range(500):
        exp = rng.randint(-112, 127)
        elems = [rng.randint(-128, 127) for _ in range(32)]
        elems[rng.randrange(32)] = rng.choice([rng.randint(64, 127), rng.randint(-128, -65)])
        words = [mx_to_fi32(m, exp) for m in elems]
        assert all(fi32_is_normalized(w) for w in words)
        assert requant_block(words) == (exp, elems)


@pytest.mark.parametrize("seed", range(3))
def test_requant_sweep(seed):
    rng = random.Random(200 + seed)
    for _ in range(500):
        block = rng.choice([8, 32])
        masked = rng.random() < 0.5
        values = [random_word(rng) if rng.random() < 0.8 else
                  rng.choice([FI32_MASK, FI32_ZERO]) for _ in range(block)]
        exp, elems = requant_block(values, masked)
        live = [v for v in values if v not in (FI32_MASK, FI32_ZERO)]
        if not live:
            assert exp == -128
            continue
        assert exp == min(max(fi32_unpack(v)[1] for v in live) + 16, 127)
        low = -127 if masked else -128
        for v, m in zip(values, elems):
            if v == FI32_MASK:
                assert m == -128
            else:
                ideal = round(value(v) / TWO ** exp)
                assert m == min(max(ideal, low), 127)
