# ============================================================================
# test_tmatmul.py  Tile layouts and TMATMUL against float64
# ============================================================================

import random
from fractions import Fraction

import numpy as np
import pytest

from cprmodel.formats import fi32_round, fi32_to_float, requant_block
from cprmodel.tmatmul import (MXINT4, MXINT8, OUT_FI32, OUT_MXINT8, OUT_NONE,
                              TmatmulFields, fi32_tile, mx_tile, mx_tile_words,
                              read_mx_tensor, tmatmul, unpack_fi32_tile,
                              unpack_mx_tile, write_mx_tensor)
from reference import encode, value


def random_tensor(rng, rows, kblocks, fmt, block, exps=(-6, 6)):
    low, high = (-128, 127) if fmt == MXINT8 else (-8, 7)
    elems = [[[rng.randint(low, high) for _ in range(block)] for _ in range(kblocks)]
             for _ in range(rows)]
    row_exps = [[rng.randint(*exps) for _ in range(kblocks)] for _ in range(rows)]
    return elems, row_exps


def float_tensor(elems, exps):
    return np.asarray(elems, dtype=np.float64) * \
        np.exp2(np.asarray(exps, dtype=np.float64))[:, :, None]


def reference_out(a, ea, b, eb):
    """Sequentially rounded accumulation from float64 block products."""
    fa, fb = float_tensor(a, ea), float_tensor(b, eb)
    products = np.einsum("mki,nki->mnk", fa, fb)
    out = np.zeros(products.shape[:2], dtype=object)
    for m in range(products.shape[0]):
        for n in range(products.shape[1]):
            acc = 0
            for k in range(products.shape[2]):
                acc = encode(value(acc) + Fraction(products[m, n, k]))
            out[m, n] = acc
    return out


def layout(m, n, k, fmt0, fmt1, block, in0_stat, out_fmt, gbuf_base=0):
    p0k = mx_tile_words(fmt0, block)
    p1k = mx_tile_words(fmt1, block)
    g0 = -(-m // block)
    g1 = -(-n // block)
    in0_base = gbuf_base
    in1_base = in0_base + g0 * k * p0k
    out_base = in1_base + g1 * k * p1k
    stationary_groups = g0 if in0_stat else g1
    out_k = 1 + block if out_fmt == OUT_MXINT8 else 4 * block
    return TmatmulFields(m=m, n=n, k=k, in0_fmt=fmt0, in1_fmt=fmt1, out_fmt=out_fmt,
                         in0_stat=in0_stat, in0_base=in0_base, in0_pitch_k=p0k,
                         in0_pitch_g=k * p0k, in1_base=in1_base, in1_pitch_k=p1k,
                         in1_pitch_g=k * p1k, out_base=out_base, out_pitch_k=out_k,
                         out_pitch_g=stationary_groups * out_k)


# ----------------------------------------------------------------------------
# Tile layouts
# ----------------------------------------------------------------------------

def test_mxint8_tile_words():
    rows = [[1, -1, 2, -2, 3, -3, 127, -128], [0] * 7 + [5]]
    words = mx_tile(MXINT8, rows, [-128, 5], 8)
    assert words[0] == 0x8080808080800580
    assert words[1] == 0x807FFD03FE02FF01
    assert words[2] == 0x0500000000000000
    assert unpack_mx_tile(MXINT8, words, 2, 8) == (rows, [-128, 5])


def test_mxint4_tile_words():
    rows = [[1, -1, 2, -2, 3, -3, 7, -8], [0] * 7 + [5], [-1] * 8]
    words = mx_tile(MXINT4, rows, [1, 2, 3], 8)
    assert len(words) == mx_tile_words(MXINT4, 3) == 3
    assert words[0] == 0x8080808080030201
    assert words[1] == 0x5000000087D3E2F1
    assert words[2] == 0x00000000FFFFFFFF
    assert unpack_mx_tile(MXINT4, words, 3, 8) == (rows, [1, 2, 3])


def test_fi32_tile_words():
    row = [fi32_round(i + 1, 0) for i in range(8)]
    words = fi32_tile([row], 8)
    assert len(words) == 4
    assert words[0] == row[0] | (row[1] << 32)
    assert words[3] == row[6] | (row[7] << 32)
    words32 = fi32_tile([row], 32)
    assert words32[0] == sum(w << (32 * i) for i, w in enumerate(row))
    assert words32[1:] == [0, 0, 0]
    assert unpack_fi32_tile(words, 1, 8) == [row]


def test_missing_rows_are_not_read():
    rng = random.Random(3)
    for fmt in (MXINT8, MXINT4):
        elems, exps = random_tensor(rng, 5, 2, fmt, 8)
        image = {}
        write_mx_tensor(image, 10, 20, 0, fmt, elems, exps, 8)
        image[10] |= 0x5A5A5A0000000000
        image[30] |= 0x5A5A5A0000000000
        if fmt == MXINT4:
            image[13] |= 0x7 << 60
        assert read_mx_tensor(image, 10, 20, 0, fmt, 5, 2, 8) == (elems, exps)


# ----------------------------------------------------------------------------
# Products against float64
# ----------------------------------------------------------------------------

CASES = [
    (32, 32, 2, MXINT8, MXINT8), (32, 32, 2, MXINT8, MXINT4), (45, 37, 3, MXINT4, MXINT8),
    (1, 64, 4, MXINT8, MXINT8), (33, 1, 1, MXINT8, MXINT4), (12, 10, 3, MXINT8, MXINT4),
    (8, 8, 5, MXINT4, MXINT4), (1, 1, 1, MXINT8, MXINT8),
]


@pytest.mark.parametrize("block", [32, 8])
@pytest.mark.parametrize("shape", CASES)
@pytest.mark.parametrize("in0_stat", [0, 1])
def test_tmatmul_against_float(block, shape, in0_stat):
    m, n, k, fmt0, fmt1 = shape
    rng = random.Random(hash((block, shape, in0_stat)) & 0xFFFF)
    a, ea = random_tensor(rng, m, k, fmt0, block, exps=(-40, 40))
    b, eb = random_tensor(rng, n, k, fmt1, block, exps=(-40, 40))
    expected = reference_out(a, ea, b, eb)

    for out_fmt in (OUT_FI32, OUT_MXINT8, OUT_NONE):
        cmd = layout(m, n, k, fmt0, fmt1, block, in0_stat, out_fmt)
        image = {}
        write_mx_tensor(image, cmd.in0_base, cmd.in0_pitch_k, cmd.in0_pitch_g, fmt0, a, ea, block)
        write_mx_tensor(image, cmd.in1_base, cmd.in1_pitch_k, cmd.in1_pitch_g, fmt1, b, eb, block)
        before = dict(image)
        out = tmatmul(image, cmd, block)
        assert np.array_equal(np.asarray(out, dtype=object), expected)
        written = {addr for addr in image if addr not in before}
        if out_fmt == OUT_NONE:
            assert not written
            continue
        check_output(image, written, cmd, expected, block)


def check_output(image, written, cmd, expected, block):
    """Decodes every output tile and checks it against OUT."""
    streamed, stationary = (cmd.n, cmd.m) if cmd.in0_stat else (cmd.m, cmd.n)
    view = expected.T if cmd.in0_stat else expected
    seen = set()
    for i in range(-(-streamed // block)):
        rows = min(block, streamed - i * block)
        for j in range(-(-stationary // block)):
            lanes = min(block, stationary - j * block)
            base = cmd.out_base + i * cmd.out_pitch_g + j * cmd.out_pitch_k
            size = 4 * rows if cmd.out_fmt == OUT_FI32 else 1 + rows
            words = [image[base + w] for w in range(size)]
            seen.update(range(base, base + size))
            for r in range(rows):
                want = list(view[i * block + r, j * block:j * block + lanes])
                want += [0] * (block - lanes)
                if cmd.out_fmt == OUT_FI32:
                    assert unpack_fi32_tile(words, rows, block)[r] == want
                else:
                    got_rows, got_exps = unpack_mx_tile(MXINT8, words, rows, block)
                    assert (got_exps[r], got_rows[r]) == requant_block(want, bool(cmd.out_masked))
                    assert all(m == 0 for m in got_rows[r][lanes:])
            if cmd.out_fmt == OUT_MXINT8:
                for r in range(rows, block):
                    assert (words[0] >> (8 * r)) & 0xFF == 0x80
    assert written == seen


def test_exact_where_representable():
    rng = random.Random(11)
    for block in (8, 32):
        a, ea = random_tensor(rng, 20, 3, MXINT8, block, exps=(2, 2))
        b, eb = random_tensor(rng, 9, 3, MXINT4, block, exps=(-3, -3))
        cmd = layout(20, 9, 3, MXINT8, MXINT4, block, 0, OUT_FI32)
        image = {}
        write_mx_tensor(image, cmd.in0_base, cmd.in0_pitch_k, cmd.in0_pitch_g, MXINT8, a, ea, block)
        write_mx_tensor(image, cmd.in1_base, cmd.in1_pitch_k, cmd.in1_pitch_g, MXINT4, b, eb, block)
        out = tmatmul(image, cmd, block)
        fa = float_tensor(a, ea).reshape(20, -1)
        fb = float_tensor(b, eb).reshape(9, -1)
        exact = fa @ fb.T
        got = np.vectorize(fi32_to_float)(np.asarray(out, dtype=np.int64))
        assert np.array_equal(got, exact)


def test_orientations_agree():
    rng = random.Random(5)
    a, ea = random_tensor(rng, 40, 2, MXINT8, 32)
    b, eb = random_tensor(rng, 7, 2, MXINT4, 32)
    outs = []
    for in0_stat in (0, 1):
        cmd = layout(40, 7, 2, MXINT8, MXINT4, 32, in0_stat, OUT_FI32)
        image = {}
        write_mx_tensor(image, cmd.in0_base, cmd.in0_pitch_k, cmd.in0_pitch_g, MXINT8, a, ea, 32)
        write_mx_tensor(image, cmd.in1_base, cmd.in1_pitch_k, cmd.in1_pitch_g, MXINT4, b, eb, 32)
        outs.append(tmatmul(image, cmd, 32))
    assert outs[0] == outs[1]


def test_corner_blocks():
    block = 32
    a = [[[0] * block, [-128] * block, [1] + [0] * 31]]
    b = [[[5] * block, [-128] * block, [1] + [0] * 31]]
    ea, eb = [[3, 127, -128]], [[-7, 127, -128]]
    cmd = layout(1, 1, 3, MXINT8, MXINT8, block, 0, OUT_MXINT8)
    image = {}
    write_mx_tensor(image, cmd.in0_base, cmd.in0_pitch_k, cmd.in0_pitch_g, MXINT8, a, ea, block)
    write_mx_tensor(image, cmd.in1_base, cmd.in1_pitch_k, cmd.in1_pitch_g, MXINT8, b, eb, block)
    out = tmatmul(image, cmd, block)
    assert out == [[0x7F7FFFFF]]
    assert image[cmd.out_base] == int.from_bytes(bytes([127] + [0x80] * 31), "little")
    assert image[cmd.out_base + 1] == 127

    cmd.k = 1
    image2 = dict(image)
    out = tmatmul(image2, cmd, block)
    assert out == [[0]]
    assert image2[cmd.out_base] == int.from_bytes(bytes([0x80] * 32), "little")
    assert image2[cmd.out_base + 1] == 0
