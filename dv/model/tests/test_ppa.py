# ============================================================================
# test_ppa.py  Inits, segments, post-processing stages and POST
# ============================================================================

import random
from fractions import Fraction

import pytest

from cprmodel.commands import OK, decode, encode_post, encode_tmatmul
from cprmodel.formats import (FI32_MASK, FI32_MAX_NEG, FI32_MAX_POS, FI32_ZERO, fi32_pack,
                              fi32_round)
from cprmodel.ppa import (bias_stage, combine_stage, post, rotary_stage, scale_stage,
                          tmatmul_command)
from cprmodel.tmatmul import (MXINT8, OUT_FI32, OUT_MXINT8, OUT_NONE, fi32_tile,
                              unpack_fi32_tile, unpack_mx_tile, write_mx_tensor)
from reference import encode, value

B = 8
ONE = fi32_pack(1 << 22, -22)
TWO = fi32_pack(1 << 22, -21)
HALF = fi32_pack(1 << 22, -23)


def pack_vector(values):
    """FI32 vector words for BLOCK = 8, two values a word."""
    padded = list(values) + [0] * (len(values) % 2)
    return [padded[i] | (padded[i + 1] << 32) for i in range(0, len(padded), 2)]


def tile_words(image, base, count):
    return [image[base + i] for i in range(count)]


# ----------------------------------------------------------------------------
# Stage arithmetic, hand-worked
# ----------------------------------------------------------------------------

def test_bias_negate_of_most_negative_fraction():
    b = fi32_pack(-(1 << 23), 0)
    # 0 - (-2^23) = 2^23, one bit beyond the fraction: 2^22 at E = 1
    assert bias_stage(FI32_ZERO, b, 1) == 0x01400000
    # 1 + 2^23 is a tie at E = 1 and rounds to the even 2^22
    assert bias_stage(fi32_pack(1, 0), b, 1) == 0x01400000
    # 3 + 2^23 rounds up to 2^22 + 2
    assert bias_stage(fi32_pack(3, 0), b, 1) == 0x01400002
    assert bias_stage(FI32_ZERO, b, 0) == 0x00800000
    # The negated mask code is the mask code
    assert bias_stage(ONE, FI32_MASK, 1) == FI32_MASK
    assert bias_stage(FI32_MASK, ONE, 1) == FI32_MASK


def test_exponent_gap():
    v = fi32_pack((1 << 22) + 1, 26)
    # Gap 24: -2^25 is half an ulp of v, the tie goes to the even fraction
    assert bias_stage(v, fi32_pack(-(1 << 23), 2), 0) == fi32_pack(1 << 22, 26)
    assert bias_stage(v, fi32_pack(1 << 22, 3), 1) == fi32_pack(1 << 22, 26)
    # Gap 25 and beyond: v is returned whatever the sign
    for b in (fi32_pack(-(1 << 23), 1), fi32_pack((1 << 23) - 1, 1), fi32_pack(5, -128)):
        assert bias_stage(v, b, 0) == v
        assert bias_stage(v, b, 1) == v
    # Largest plus a tiny value is still Largest, not a saturation artefact
    assert bias_stage(FI32_MAX_POS, fi32_pack(1, -128), 0) == FI32_MAX_POS


def test_saturation():
    assert scale_stage(FI32_MAX_POS, TWO) == FI32_MAX_POS
    assert scale_stage(FI32_MAX_NEG, TWO) == FI32_MAX_NEG
    assert scale_stage(FI32_MAX_POS, fi32_pack(-(1 << 22), -21)) == FI32_MAX_NEG
    assert bias_stage(FI32_MAX_POS, FI32_MAX_POS, 0) == FI32_MAX_POS
    assert bias_stage(FI32_MAX_NEG, FI32_MAX_POS, 1) == FI32_MAX_NEG
    # Scale by a mask code, even of zero, is the mask code
    assert scale_stage(FI32_ZERO, FI32_MASK) == FI32_MASK
    assert scale_stage(HALF, TWO) == ONE


def test_rotary_pair():
    # x = 1, y = 2, c = 1, s = 0.5: x' = 1 - 1 = 0, y' = 0.5 + 2 = 2.5
    assert rotary_stage(ONE, TWO, (1, 0), (1, -1)) == (FI32_ZERO, 0xEB500000)
    # A masked partner passes both values unchanged
    assert rotary_stage(FI32_MASK, TWO, (1, 0), (1, -1)) == (FI32_MASK, TWO)
    assert rotary_stage(ONE, FI32_MASK, (1, 0), (1, -1)) == (ONE, FI32_MASK)
    # Each output is rounded once: (2^23 - 1) x 127 - 1 x 1
    x = fi32_pack((1 << 23) - 1, 0)
    first, _ = rotary_stage(x, ONE, (127, 0), (1, 0))
    assert first == fi32_round(((1 << 23) - 1) * 127 - 1, 0)


def test_combine():
    assert combine_stage(TWO, 1, -3, -1) == fi32_pack(-3 << 21, -21)
    assert combine_stage(TWO, 2, -128, -7) == fi32_pack(1 << 22, -22)
    assert combine_stage(FI32_MASK, 2, 5, 0) == FI32_MASK
    # The combine element is never a mask: -128 is a value
    assert combine_stage(FI32_ZERO, 2, -128, 0) == fi32_pack(-(1 << 23), -16)


def test_stages_against_fractions():
    rng = random.Random(5)

    def word():
        return fi32_round(rng.randint(-(1 << 26), 1 << 26), rng.randint(-140, 120))

    for _ in range(3000):
        v, b = word(), word()
        negate = rng.randint(0, 1)
        assert bias_stage(v, b, negate) == encode(value(v) + (-1 if negate else 1) * value(b))
        assert scale_stage(v, b) == encode(value(v) * value(b))
        c = (rng.randint(-128, 127), rng.randint(-128, 127))
        s = (rng.randint(-128, 127), rng.randint(-128, 127))
        fc, fs = Fraction(c[0]) * Fraction(2) ** c[1], Fraction(s[0]) * Fraction(2) ** s[1]
        assert rotary_stage(v, b, c, s) == (encode(value(v) * fc - value(b) * fs),
                                            encode(value(v) * fs + value(b) * fc))


# ----------------------------------------------------------------------------
# TMATMUL with inits
# ----------------------------------------------------------------------------

def matmul_image(m, n, a_rows, b_rows, a_exp=0, b_exp=0):
    """IN0 at 0, IN1 at 100, one K block each."""
    image = {}
    write_mx_tensor(image, 0, 0, B + 1, MXINT8, [[r] for r in a_rows],
                    [[a_exp]] * m, B)
    write_mx_tensor(image, 100, 0, B + 1, MXINT8, [[r] for r in b_rows],
                    [[b_exp]] * n, B)
    return image


def command(m, n, **values):
    fields = dict(m=m, k=1, in0_base=0, in0_pitch_g=B + 1, in1_pitch_g=B + 1,
                  seg0_n=n, seg0_in1_base=100, seg0_out_base=1000, out_fmt=OUT_FI32,
                  out_pitch_k=4 * B, out_pitch_g=8 * B)
    fields.update(values)
    decoded = decode(encode_tmatmul(**fields), B)
    assert decoded.status == OK, decoded.reason
    return decoded.fields


def test_causal_first_token_and_masked_row():
    # Query positions 0 and 1 against keys 1 to 3: row 0 sees no key
    a = [[1] + [0] * 7, [1] + [0] * 7]
    b = [[2] + [0] * 7] * 3
    image = matmul_image(2, 3, a, b)
    out = tmatmul_command(image, command(2, 3, init=1, init_a=0, init_b=1), B)[0]
    assert out == [[FI32_MASK] * 3, [0xEB400000, FI32_MASK, FI32_MASK]]
    rows = unpack_fi32_tile(tile_words(image, 1000, 8), 2, B)
    assert rows[0][:3] == [FI32_MASK] * 3 and rows[0][3:] == [0] * 5
    assert rows[1][:3] == [0xEB400000, FI32_MASK, FI32_MASK]

    # Masked MXINT8 output: a fully masked row is -128 with the exponent -128
    image = matmul_image(2, 3, a, b)
    tmatmul_command(image, command(2, 3, init=1, init_a=0, init_b=1, out_fmt=OUT_MXINT8,
                                   out_masked=1, out_pitch_k=B + 1), B)
    rows, exps = unpack_mx_tile(MXINT8, tile_words(image, 1000, 3), 2, B)
    # Row 1: the value 2 sets the block exponent -21 + 16, so it becomes 64
    assert exps == [-128, -5]
    assert rows == [[-128] * 3 + [0] * 5, [64, -128, -128] + [0] * 5]

    # First token: query 0 sees key 0 only
    image = matmul_image(1, 3, a[:1], b)
    out = tmatmul_command(image, command(1, 3, init=1), B)[0]
    assert out == [[0xEB400000, FI32_MASK, FI32_MASK]]


def test_causal_diagonal_straddle_and_bias():
    # Query positions 4 to 11 against keys 0 to 15
    rng = random.Random(3)
    a = [[rng.randint(-128, 127) for _ in range(B)] for _ in range(8)]
    b = [[rng.randint(-128, 127) for _ in range(B)] for _ in range(16)]
    image = matmul_image(8, 16, a, b, -3, 2)
    fields = command(8, 16, init=1, init_a=4, init_b=0, bias_mode=3, bias_arg=ONE)
    out = tmatmul_command(image, fields, B)[0]
    for m in range(8):
        for n in range(16):
            if n > 4 + m:
                assert out[m][n] == FI32_MASK
            else:
                dot = sum(x * y for x, y in zip(a[m], b[n]))
                assert out[m][n] == encode(Fraction(dot, 2) + 1), (m, n)


@pytest.mark.parametrize("init", [1, 2])
def test_extremes_under_both_inits(init):
    # -128 blocks at exponent 127: every product saturates
    a = [[-128] * B, [-128] * B]
    b = [[-128] * B, [127] * B]
    image = matmul_image(2, 2, a, b, 127, 127)
    extra = {}
    if init == 2:
        # Partial sums: Most negative, mask, zero and one
        for offset, word in enumerate(fi32_tile([[FI32_MAX_NEG, FI32_MASK], [0, ONE]], B)):
            image[1600 + offset] = word
        extra = dict(init_base=1600, init_a=4 * B, init_b=8 * B)
    else:
        extra = dict(init_a=0, init_b=1)
    out = tmatmul_command(image, command(2, 2, init=init, **extra), B)[0]
    if init == 1:
        assert out == [[FI32_MASK, FI32_MASK], [FI32_MAX_POS, FI32_MASK]]
    else:
        assert out == [[FI32_MAX_POS, FI32_MASK], [FI32_MAX_POS, FI32_MAX_NEG]]


def test_partial_sum_init_adds_first_block():
    a = [[1] + [0] * 7]
    b = [[3] + [0] * 7, [-1] + [0] * 7]
    image = matmul_image(1, 2, a, b)
    # Tile stored as OUT^T with IN0 stationary: two rows of one value
    for offset, word in enumerate(fi32_tile([[HALF], [fi32_pack((1 << 23) - 1, 0)]], B)):
        image[1600 + offset] = word
    fields = command(1, 2, init=2, init_base=1600, init_a=4 * B, init_b=4 * B,
                     seg0_in0_stat=1)
    out = tmatmul_command(image, fields, B)[0]
    # 0.5 + 3 and (2^23 - 1) - 1
    assert out == [[fi32_pack(7 << 20, -21), fi32_pack((1 << 23) - 2, 0)]]


def test_segments_share_in0_and_count_n():
    rng = random.Random(9)
    a = [[rng.randint(-5, 5) for _ in range(B)] for _ in range(3)]
    b = [[rng.randint(-5, 5) for _ in range(B)] for _ in range(5)]
    image = matmul_image(3, 5, a, b)
    bias = [fi32_round(i + 1, 0) for i in range(5)]
    for offset, word in enumerate(pack_vector(bias)):
        image[2000 + offset] = word
    fields = command(3, 2, nseg_m1=1, seg1_n=3, seg1_in1_base=100 + 3, seg1_out_base=1500,
                     seg1_in0_stat=1, bias_mode=1, bias_arg=2000)
    # Segment 1 reads IN1 rows 2 to 4 from the same tiles
    image_rows = {}
    write_mx_tensor(image_rows, 103, 0, B + 1, MXINT8, [[r] for r in b[2:]], [[0]] * 3, B)
    image.update(image_rows)
    first, second = tmatmul_command(image, fields, B)
    for m in range(3):
        for n in range(2):
            dot = sum(x * y for x, y in zip(a[m], b[n]))
            assert first[m][n] == encode(Fraction(dot + n + 1))
        for n in range(3):
            dot = sum(x * y for x, y in zip(a[m], b[2 + n]))
            assert second[m][n] == encode(Fraction(dot + n + 3))
    # IN0 stationary: the output tile is OUT^T, row n holds the M values
    rows = unpack_fi32_tile(tile_words(image, 1500, 12), 3, B)
    assert [row[:3] for row in rows] == [[second[m][n] for m in range(3)] for n in range(3)]


# ----------------------------------------------------------------------------
# POST
# ----------------------------------------------------------------------------

def test_post_masked_decode_and_extremes():
    image = {}
    elems = [[[-128] * B], [[-128, 127, 0, 1, -1, 5, -128, 2]]]
    write_mx_tensor(image, 0, 0, B + 1, MXINT8, elems, [[127], [-3]], B)
    v = decode(encode_post(rows=2, blocks=1, in_masked=1, out_fmt=OUT_FI32, out_base=100,
                           out_pitch_g=4 * B), B)
    assert v.status == OK
    out = post(image, v.fields, B)
    assert out[0] == [FI32_MASK] * B
    assert out[1][1] == fi32_pack(127 << 16, -19) and out[1][6] == FI32_MASK

    # Not masked: -128 at exponent 127 is -2^134, -2^23 at E = 111
    v = decode(encode_post(rows=2, blocks=1, out_fmt=OUT_MXINT8, out_base=100,
                           out_pitch_g=B + 1), B)
    out = post(image, v.fields, B)
    assert out[0] == [0x6F800000] * B
    rows, exps = unpack_mx_tile(MXINT8, tile_words(image, 100, 3), 2, B)
    assert exps[0] == 127 and rows[0] == [-128] * B
    v = decode(encode_post(rows=2, blocks=1, out_fmt=OUT_MXINT8, out_masked=1, out_base=100,
                           out_pitch_g=B + 1), B)
    post(image, v.fields, B)
    rows, exps = unpack_mx_tile(MXINT8, tile_words(image, 100, 3), 2, B)
    assert exps[0] == 127 and rows[0] == [-127] * B


def test_post_bias_along_m_and_n_in_place():
    image = {}
    elems = [[[1] * B, [2] * B] for _ in range(3)]
    write_mx_tensor(image, 0, B + 1, 2 * (B + 1), MXINT8, elems, [[0, 0]] * 3, B)
    for offset, word in enumerate(pack_vector([fi32_round(10 * r, 0) for r in range(3)])):
        image[500 + offset] = word
    fields = dict(rows=3, blocks=2, in_pitch_k=B + 1, in_pitch_g=2 * (B + 1),
                  out_pitch_k=B + 1, out_pitch_g=2 * (B + 1), out_fmt=OUT_MXINT8,
                  bias_mode=2, bias_arg=500, bias_negate=1, scale_mode=3, scale_arg=TWO)
    out = post(image, decode(encode_post(**fields), B).fields, B)
    # (x - 10 r) x 2
    assert [out[r][0] for r in range(3)] == [TWO, fi32_round(-18, 0), fi32_round(-38, 0)]
    assert out[2][B] == fi32_round(-36, 0)
    assert decode(encode_post(**dict(fields, out_fmt=OUT_NONE)), B).status != OK
