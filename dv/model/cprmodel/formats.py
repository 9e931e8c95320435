# ============================================================================
# formats.py  FI32 and MX block arithmetic, exact
# ============================================================================

import math

FI32_MASK = 0x7F800000
FI32_ZERO = 0x00000000
FI32_MAX_POS = 0x7F7FFFFF
FI32_MAX_NEG = 0x7F800001

FRAC_MIN = -(1 << 23)
FRAC_MAX = (1 << 23) - 1
EXP_MIN = -128
EXP_MAX = 127


# ----------------------------------------------------------------------------
# Field helpers
# ----------------------------------------------------------------------------

def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def rne_shift(num, shift):
    """num x 2^shift rounded to nearest, ties to even."""
    if shift >= 0:
        return num << shift
    drop = -shift
    quotient, remainder = divmod(num, 1 << drop)
    half = 1 << (drop - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def fi32_pack(frac, exp):
    return ((exp & 0xFF) << 24) | (frac & 0xFFFFFF)


def fi32_unpack(w):
    return sign_extend(w, 24), sign_extend(w >> 24, 8)


def fi32_is_normalized(w):
    frac, exp = fi32_unpack(w)
    if w == FI32_ZERO:
        return True
    if frac == 0:
        return False
    if exp == EXP_MIN:
        return True
    return ((frac >> 23) & 1) != ((frac >> 22) & 1)


def fi32_to_float(w):
    frac, exp = fi32_unpack(int(w))
    return math.ldexp(float(frac), exp)


# ----------------------------------------------------------------------------
# Rounding of an exact value num x 2^exp2
# ----------------------------------------------------------------------------

def fi32_round(num, exp2):
    if num == 0:
        return FI32_ZERO

    # Below this exponent the quotient needs at least 25 bits.
    exp = max(EXP_MIN, exp2 + abs(num).bit_length() - 25)
    while True:
        frac = rne_shift(num, exp2 - exp)
        if FRAC_MIN <= frac <= FRAC_MAX:
            break
        exp += 1

    if frac == 0:
        return FI32_ZERO

    # A negative quotient can round up to -2^22. The same value is encoded
    # as -2^23 one exponent lower, which keeps every result normalized.
    if frac == -(1 << 22) and exp > EXP_MIN:
        frac, exp = FRAC_MIN, exp - 1

    if exp > EXP_MAX or (exp == EXP_MAX and frac == FRAC_MIN):
        return FI32_MAX_POS if frac > 0 else FI32_MAX_NEG
    return fi32_pack(frac, exp)


# ----------------------------------------------------------------------------
# Add, multiply, accumulate
# ----------------------------------------------------------------------------

def fi32_add(a, b):
    if a == FI32_MASK or b == FI32_MASK:
        return FI32_MASK
    frac_a, exp_a = fi32_unpack(a)
    frac_b, exp_b = fi32_unpack(b)
    base = min(exp_a, exp_b)
    num = (frac_a << (exp_a - base)) + (frac_b << (exp_b - base))
    return fi32_round(num, base)


def fi32_mul(a, b):
    if a == FI32_MASK or b == FI32_MASK:
        return FI32_MASK
    frac_a, exp_a = fi32_unpack(a)
    frac_b, exp_b = fi32_unpack(b)
    return fi32_round(frac_a * frac_b, exp_a + exp_b)


def acc_step(running, s, e, first):
    """Adds the block product s x 2^e to the running FI32 value."""
    if first:
        return fi32_round(s, e)
    if running == FI32_MASK:
        return FI32_MASK
    frac, exp = fi32_unpack(running)
    base = min(exp, e)
    num = (frac << (exp - base)) + (s << (e - base))
    return fi32_round(num, base)


# ----------------------------------------------------------------------------
# Conversions
# ----------------------------------------------------------------------------

def mx_to_fi32(m, e, masked=False):
    if masked and m == -128:
        return FI32_MASK
    return fi32_round(m, e)


def requant_block(values, masked_out=False):
    """Requantizes FI32 words to (block exponent, signed elements)."""
    live = [fi32_unpack(v) for v in values
            if v != FI32_MASK and fi32_unpack(v)[0] != 0]
    if not live:
        return EXP_MIN, [-128 if v == FI32_MASK else 0 for v in values]

    block_exp = min(max(exp for _, exp in live) + 16, EXP_MAX)
    low = -127 if masked_out else -128
    elems = []
    for v in values:
        if v == FI32_MASK:
            elems.append(-128)
            continue
        frac, exp = fi32_unpack(v)
        m = rne_shift(frac, exp - block_exp)
        elems.append(min(max(m, low), 127))
    return block_exp, elems
