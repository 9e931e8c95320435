# ============================================================================
# reference.py  Independent FI32 rounding with fractions
# ============================================================================

from fractions import Fraction

MASK = 0x7F800000


def value(w):
    frac = w & 0xFFFFFF
    frac -= (frac >> 23) << 24
    exp = (w >> 24) & 0xFF
    exp -= (exp >> 7) << 8
    return Fraction(frac) * Fraction(2) ** exp


def encode(v):
    """Rounds the exact Fraction v to an FI32 word by the stated rule."""
    if v == 0:
        return 0
    # Start a few exponents below the magnitude so the search stays short
    scale = v.numerator.bit_length() - v.denominator.bit_length()
    exp = max(-128, scale - 30)
    while True:
        q = round(v / Fraction(2) ** exp)
        if -(1 << 23) <= q < (1 << 23):
            break
        exp += 1
    rounded = q * Fraction(2) ** exp
    if rounded == 0:
        return 0
    limit = ((1 << 23) - 1) * Fraction(2) ** 127
    if rounded > limit:
        return 0x7F7FFFFF
    if rounded < -limit:
        return 0x7F800001

    # Smallest exponent at which the rounded value is an exact 24-bit fraction
    for exp in range(max(-128, scale - 30), 128):
        frac = rounded / Fraction(2) ** exp
        if frac.denominator == 1 and -(1 << 23) <= frac < (1 << 23):
            return ((exp & 0xFF) << 24) | (int(frac) & 0xFFFFFF)
    raise AssertionError("no encoding")
