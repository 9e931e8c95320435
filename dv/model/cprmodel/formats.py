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


# ----------------------------------------------------------------------------
# Floating-point elements
# ----------------------------------------------------------------------------

# E4M3 values are held as integers in steps of 2^-9, E2M1 values as twice the
# element, so every element is an exact integer.
E4M3_STEP = -9
E4M3_TOP = 448 << 9
E4M3_MASK = 0xFF
E2M1_STEP = -1


def e4m3_units(code):
    """E4M3 element in steps of 2^-9; 0x7F and 0xFF read as plus and minus 448."""
    exp, mant = (code >> 3) & 0xF, code & 0x7
    if exp == 0:
        mag = mant
    elif exp == 15 and mant == 7:
        mag = E4M3_TOP
    else:
        mag = (8 + mant) << (exp - 1)
    return -mag if code & 0x80 else mag


def e2m1_units(code):
    """Twice an E2M1 element."""
    exp, mant = (code >> 1) & 0x3, code & 0x1
    mag = mant if exp == 0 else (2 + mant) << (exp - 1)
    return -mag if code & 0x8 else mag


def e4m3_code(units):
    """Code of an E4M3 grid value in steps of 2^-9; zero is 0x00, 448 is 0x7E."""
    mag = abs(units)
    if mag < 8:
        code = mag
    else:
        exp = mag.bit_length() - 3
        code = (exp << 3) | ((mag >> (exp - 1)) - 8)
    return code | 0x80 if units < 0 else code


def fp8_to_fi32(code, x, masked=False):
    if masked and code == E4M3_MASK:
        return FI32_MASK
    return fi32_round(e4m3_units(code), x + E4M3_STEP)


def fp4_to_fi32(code, x):
    return fi32_round(e2m1_units(code), x + E2M1_STEP)


# ----------------------------------------------------------------------------
# Floating-point blocks onto the integer grid of the array
# ----------------------------------------------------------------------------

def fp8_grid_block(codes):
    """MXFP8 block as (integer elements, exponent adjustment).

    With kmax the binade of the largest element, every element is rounded to
    nearest even to a multiple of 2^(kmax - 6). An all-zero block gives zero
    elements and adjustment 0.
    """
    units = [e4m3_units(c) for c in codes]
    top = max(abs(u) for u in units)
    if top == 0:
        return [0] * len(units), 0
    kmax = top.bit_length() - 1 + E4M3_STEP
    adjust = kmax - 6
    return [rne_shift(u, E4M3_STEP - adjust) for u in units], adjust


def fp4_grid_block(codes):
    return [e2m1_units(c) for c in codes], E2M1_STEP


# ----------------------------------------------------------------------------
# Requantization to MXFP8
# ----------------------------------------------------------------------------

def e4m3_round(num, exp2, x):
    """|num| x 2^exp2 rounded once to nearest even on the E4M3 grid of X.

    Returns the magnitude in steps of 2^(X - 9), before saturation.
    """
    mag = abs(num)
    if mag == 0:
        return 0
    binade = mag.bit_length() - 1 + exp2 - x
    step = max(binade - 3, E4M3_STEP)
    return rne_shift(mag, exp2 - x - step) << (step - E4M3_STEP)


def fp8_fit_exponent(num, exp2):
    """Smallest X at which |num| x 2^exp2 rounds to at most 448."""
    # One exponent below the binade estimate the value rounds to 512 or more.
    x = max(exp2 + abs(num).bit_length() - 10, EXP_MIN - 1)
    while x < EXP_MAX and e4m3_round(num, exp2, x) > E4M3_TOP:
        x += 1
    return x


def requant_fp8_exact(values):
    """Requantizes exact values (num, exp2), None for masked, to (X, codes)."""
    live = [v for v in values if v is not None and v[0] != 0]
    if not live:
        return EXP_MIN, [E4M3_MASK if v is None else 0 for v in values]

    x = min(max(max(fp8_fit_exponent(num, exp2) for num, exp2 in live), EXP_MIN), EXP_MAX)
    codes = []
    for v in values:
        if v is None:
            codes.append(E4M3_MASK)
            continue
        mag = min(e4m3_round(v[0], v[1], x), E4M3_TOP)
        codes.append(e4m3_code(-mag if v[0] < 0 else mag))
    return x, codes


def requant_fp8_block(words):
    """Requantizes FI32 words to (X, E4M3 codes); the mask code gives 0xFF."""
    return requant_fp8_exact([None if w == FI32_MASK else fi32_unpack(w) for w in words])
