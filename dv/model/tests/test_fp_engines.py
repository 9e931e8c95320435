# ============================================================================
# test_fp_engines.py  MXFP8 and MXFP4 in commands, TMATMUL, PPA, REDUCE, TMU
# ============================================================================

import random
from fractions import Fraction

import pytest

from cprmodel.commands import encode as encode_fields
from cprmodel.commands import (MALFORMED, OK, OP_POST, OP_REDUCE, OP_TMATMUL, OP_TMU,
                               decode, encode_post, encode_reduce, encode_tmatmul,
                               encode_tmu, get_bits, tmatmul_fields)
from cprmodel.formats import FI32_MASK, FI32_MAX_NEG, FI32_ZERO
from cprmodel.ppa import post, tmatmul_command
from cprmodel.red import reduce_command
from cprmodel.tmatmul import (MXFP4, MXFP8, MXINT4, MXINT8, OUT_FI32, OUT_MXFP8,
                              OUT_MXINT8, TmatmulFields, fi32_tile, mx_tile,
                              mx_tile_words, read_mx_tensor, tmatmul, unpack_fi32_tile,
                              write_mx_tensor)
from cprmodel.tmu import tmu
from fp_reference import (TWO, array_block_reference, check_fp8_block, e2m1_exact,
                          e4m3_exact, fi32_exact, int8_requant_reference)
from reference import encode, value

KIND = {MXINT8: "int", MXINT4: "int", MXFP8: "fp8", MXFP4: "fp4"}
ALL_FORMATS = (MXINT8, MXINT4, MXFP8, MXFP4)


def random_element(rng, fmt):
    if fmt == MXINT8:
        return rng.randint(-128, 127)
    if fmt == MXINT4:
        return rng.randint(-8, 7)
    if fmt == MXFP8:
        return rng.choice([rng.randrange(256), 0, 0x7E, 0xFF, 0x7F, 0x80, rng.randrange(8)])
    return rng.randrange(16)


def random_exponent(rng):
    return rng.choice([rng.randint(-8, 8), rng.randint(-128, 127), -128, 127])


def element_value(fmt, element):
    if fmt == MXFP8:
        return e4m3_exact(element)
    if fmt == MXFP4:
        return e2m1_exact(element)
    return Fraction(element)


def random_tensor(rng, rows, kblocks, fmt, block):
    elems = [[[random_element(rng, fmt) for _ in range(block)] for _ in range(kblocks)]
             for _ in range(rows)]
    exps = [[random_exponent(rng) for _ in range(kblocks)] for _ in range(rows)]
    return elems, exps


def layout(m, n, k, fmt0, fmt1, block, out_fmt=OUT_FI32):
    p0k, p1k = mx_tile_words(fmt0, block), mx_tile_words(fmt1, block)
    g0, g1 = -(-m // block), -(-n // block)
    in1_base = g0 * k * p0k
    out_base = in1_base + g1 * k * p1k
    out_k = 4 * block if out_fmt == OUT_FI32 else 1 + block
    return TmatmulFields(m=m, n=n, k=k, in0_fmt=fmt0, in1_fmt=fmt1, out_fmt=out_fmt,
                         in0_base=0, in0_pitch_k=p0k, in0_pitch_g=k * p0k,
                         in1_base=in1_base, in1_pitch_k=p1k, in1_pitch_g=k * p1k,
                         out_base=out_base, out_pitch_k=out_k, out_pitch_g=g1 * out_k)


def place_operands(image, fields, a, ea, b, eb, block):
    write_mx_tensor(image, fields.in0_base, fields.in0_pitch_k, fields.in0_pitch_g,
                    fields.in0_fmt, a, ea, block)
    write_mx_tensor(image, fields.in1_base, fields.in1_pitch_k, fields.in1_pitch_g,
                    fields.in1_fmt, b, eb, block)


def reference_matmul(fmt0, a, ea, fmt1, b, eb, init=None):
    out = []
    for m in range(len(a)):
        row = []
        for n in range(len(b)):
            acc = FI32_ZERO if init is None else init[m][n]
            for k in range(len(a[0])):
                ia, xa = array_block_reference(KIND[fmt0], a[m][k], ea[m][k])
                ib, xb = array_block_reference(KIND[fmt1], b[n][k], eb[n][k])
                total = sum(p * q for p, q in zip(ia, ib))
                if acc != FI32_MASK:
                    acc = encode(value(acc) + total * TWO ** (xa + xb))
            row.append(acc)
        out.append(row)
    return out


def run_command(image, cmd, block, runner):
    decoded = decode(cmd, block)
    assert decoded.status == OK, decoded.reason
    return runner(image, decoded.fields, block)


def fi32_row_tiles(image, base, rows, block):
    """Writes rows of BLOCK FI32 words as one-block FI32 tiles in a column."""
    for offset, word in enumerate(fi32_tile(rows, block)):
        image[base + offset] = word
    return dict(in_base=base, in_pitch_k=4 * block, in_pitch_g=4 * block)


# ----------------------------------------------------------------------------
# Command fields
# ----------------------------------------------------------------------------

def test_field_positions():
    cmd = encode_fields(OP_TMATMUL, in0_fp=1, in1_fp=1, comb_fp8=1)
    assert (get_bits(cmd, 0, 18, 1), get_bits(cmd, 0, 19, 1), get_bits(cmd, 1, 31, 1)) == \
        (1, 1, 1)
    assert get_bits(encode_fields(OP_POST, in_fp8=1), 0, 15, 1) == 1
    assert get_bits(encode_fields(OP_POST, comb_fp8=1), 1, 31, 1) == 1
    assert get_bits(encode_fields(OP_REDUCE, in_fp8=1), 0, 15, 1) == 1
    cmd = encode_fields(OP_TMU, src_fp8=1, dst_fp8=1)
    assert (get_bits(cmd, 0, 10, 1), get_bits(cmd, 0, 11, 1)) == (1, 1)


def test_operand_formats_round_trip():
    for fmt0 in ALL_FORMATS:
        for fmt1 in ALL_FORMATS:
            fields = layout(40, 20, 2, fmt0, fmt1, 32, OUT_MXFP8)
            decoded = decode(encode_tmatmul(fields))
            assert decoded.status == OK, decoded.reason
            assert decoded.fields["in0_fmt"] == fmt0 % 2
            assert decoded.fields["in0_fp"] == fmt0 // 2
            assert tmatmul_fields(decoded.fields) == fields


def test_fp4_pitch_rule():
    base = layout(40, 40, 2, MXINT8, MXFP4, 32)
    assert base.in1_pitch_k == 17
    assert decode(encode_tmatmul(base)).status == OK
    base.in1_pitch_k = 16
    assert decode(encode_tmatmul(base)).status == MALFORMED
    base.in1_pitch_k = 17
    base.in0_fmt = MXFP8
    base.in0_pitch_k = 32
    assert decode(encode_tmatmul(base)).status == MALFORMED


def test_malformed_format_bits():
    tm = encode_tmatmul(layout(32, 32, 1, MXFP8, MXFP4, 32, OUT_MXFP8))
    assert decode(tm).status == OK
    assert decode(encode_tmatmul(layout(32, 32, 1, MXFP8, MXFP4, 32, OUT_MXFP8),
                                 comb_fp8=1)).status == MALFORMED
    assert decode(encode_tmatmul(layout(32, 32, 1, MXFP8, MXFP4, 32, OUT_MXFP8),
                                 comb_fp8=1, combine=2, aux_a=12000)).status == OK

    post_fields = dict(rows=32, blocks=1, in_base=0, out_base=100, out_fmt=3)
    assert decode(encode_post(**post_fields)).status == OK
    assert decode(encode_post(**post_fields, in_fp8=1)).status == OK
    assert decode(encode_post(**post_fields, in_fp8=1, in_fi32=1)).status == MALFORMED
    assert decode(encode_post(**post_fields, comb_fp8=1)).status == MALFORMED
    assert decode(encode_post(**post_fields, comb_fp8=1, combine=1, aux_a=200)).status == OK
    # A table load does not check the input and combine bits
    assert decode(encode_post(table_load=1, func=1, out_fmt=2, in_fi32=1, in_fp8=1,
                              comb_fp8=1)).status == OK

    red = dict(rows=32, blocks=1, in_base=0, out_base=100)
    for kind in (0, 1, 2):
        assert decode(encode_reduce(**red, kind=kind, in_fp8=1)).status == OK
    assert decode(encode_reduce(**red, kind=0, in_fp8=1, in_fi32=1)).status == MALFORMED

    moves = dict(src_base=0, rows=4, dst_base=100, count1=1, count2=1)
    for src_fp8, dst_fp8 in ((1, 0), (0, 1), (1, 1)):
        bits = dict(src_fp8=src_fp8, dst_fp8=dst_fp8)
        assert decode(encode_tmu(kind=0, **moves, **bits)).status == MALFORMED
        assert decode(encode_tmu(kind=1, rows=4, dst_base=100, count1=1, count2=1,
                                 **bits)).status == MALFORMED
        assert decode(encode_tmu(kind=2, **moves, **bits)).status == OK


# ----------------------------------------------------------------------------
# TMATMUL
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("fmt0", ALL_FORMATS)
def test_tmatmul_every_format_pair(fmt0):
    block = 8
    rng = random.Random(50 + fmt0)
    for fmt1 in ALL_FORMATS:
        m, n, k = 9, 10, 2
        a, ea = random_tensor(rng, m, k, fmt0, block)
        b, eb = random_tensor(rng, n, k, fmt1, block)
        fields = layout(m, n, k, fmt0, fmt1, block)
        image = {}
        place_operands(image, fields, a, ea, b, eb, block)
        expected = reference_matmul(fmt0, a, ea, fmt1, b, eb)
        assert tmatmul(image, fields, block) == expected
        image = {}
        place_operands(image, fields, a, ea, b, eb, block)
        got = run_command(image, encode_tmatmul(fields), block, tmatmul_command)
        assert got == [expected]


def test_tmatmul_fp8_output():
    block = 8
    rng = random.Random(61)
    m, n, k = 10, 12, 2
    a, ea = random_tensor(rng, m, k, MXFP8, block)
    b, eb = random_tensor(rng, n, k, MXINT8, block)
    for in0_stat in (0, 1):
        fields = layout(m, n, k, MXFP8, MXINT8, block, OUT_MXFP8)
        fields.in0_stat = in0_stat
        if in0_stat:
            fields.out_pitch_g = 2 * (1 + block)
        image = {}
        place_operands(image, fields, a, ea, b, eb, block)
        out = run_command(image, encode_tmatmul(fields), block, tmatmul_command)[0]
        assert out == reference_matmul(MXFP8, a, ea, MXINT8, b, eb)
        stored = [list(r) for r in zip(*out)] if in0_stat else out
        elems, exps = read_mx_tensor(image, fields.out_base, fields.out_pitch_k,
                                     fields.out_pitch_g, MXFP8, len(stored), 2, block)
        for r, row in enumerate(stored):
            for j in range(2):
                words = row[j * block:(j + 1) * block]
                words += [FI32_ZERO] * (block - len(words))
                check_fp8_block(exps[r][j], elems[r][j], [fi32_exact(w) for w in words])


def test_tmatmul_block_pair_rounded_away():
    # Q = [448, 0.5, 0, ...] and K = [0, 448, 0, ...], both MXFP8 at X = 0
    block = 32
    q = [0x7E, 0x30] + [0] * 30
    key = [0x00, 0x7E] + [0] * 30
    assert sum(e4m3_exact(x) * e4m3_exact(y) for x, y in zip(q, key)) == 224
    fields = layout(1, 1, 1, MXFP8, MXFP8, block)
    image = {}
    place_operands(image, fields, [[q]], [[0]], [[key]], [[0]], block)
    assert tmatmul(image, fields, block) == [[FI32_ZERO]]


def test_tmatmul_exponent_extremes():
    block = 8
    pad = [0] * (block - 1)
    cases = [
        # -448 at X = 127 against 127 at 127 saturates instead of wrapping
        (MXFP8, [0xFE] + pad, 127, MXINT8, [127] + pad, 127, FI32_MAX_NEG),
        (MXFP8, [0x7F] + pad, 127, MXINT8, [-128] + pad, 127, FI32_MAX_NEG),
        # 0.5 at X = -128 needs operand exponent -129
        (MXFP4, [0x1] + pad, -128, MXINT8, [127] + pad, 127, encode(Fraction(127, 4))),
        (MXFP4, [0x1] + pad, -128, MXFP8, [0x7E] + pad, -128, FI32_ZERO),
        (MXFP8, [0x01] + pad, -128, MXFP8, [0x7E] + pad, 127,
         encode(Fraction(448) * TWO ** -10)),
        (MXFP4, [0xF] + pad, 127, MXFP4, [0x7] + pad, 127, encode(-36 * TWO ** 254)),
    ]
    for fmt0, q, x0, fmt1, key, x1, expected in cases:
        fields = layout(1, 1, 1, fmt0, fmt1, block)
        image = {}
        place_operands(image, fields, [[q]], [[x0]], [[key]], [[x1]], block)
        got = tmatmul(image, fields, block)
        assert got == [[expected]]
        assert got == reference_matmul(fmt0, [[q]], [[x0]], fmt1, [[key]], [[x1]])


def test_tmatmul_mask_code_operand_reads_minus_448():
    block = 8
    fields = layout(1, 1, 1, MXFP8, MXINT8, block)
    image = {}
    place_operands(image, fields, [[[0xFF] + [0] * 7]], [[0]], [[[1] + [0] * 7]], [[0]],
                   block)
    assert tmatmul(image, fields, block) == [[encode(Fraction(-448))]]


@pytest.mark.parametrize("out_masked", [0, 1])
def test_causal_scores_written_as_fp8_mask(out_masked):
    block = 8
    rng = random.Random(70 + out_masked)
    m = n = 8
    a, ea = random_tensor(rng, m, 1, MXINT8, block)
    b, eb = random_tensor(rng, n, 1, MXFP8, block)
    fields = layout(m, n, 1, MXINT8, MXFP8, block, OUT_MXFP8)
    image = {}
    place_operands(image, fields, a, ea, b, eb, block)
    cmd = encode_tmatmul(fields, init=1, init_a=0, init_b=2, out_masked=out_masked)
    out = run_command(image, cmd, block, tmatmul_command)[0]
    init = [[FI32_MASK if 2 + c > r else FI32_ZERO for c in range(n)] for r in range(m)]
    assert out == reference_matmul(MXINT8, a, ea, MXFP8, b, eb, init)
    elems, exps = read_mx_tensor(image, fields.out_base, fields.out_pitch_k,
                                 fields.out_pitch_g, MXFP8, m, 1, block)
    for r in range(m):
        assert [e == 0xFF for e in elems[r][0]] == [2 + c > r for c in range(n)]
        check_fp8_block(exps[r][0], elems[r][0], [fi32_exact(w) for w in out[r]])
    assert elems[0][0] == [0xFF] * 2 + elems[0][0][2:]


# ----------------------------------------------------------------------------
# POST
# ----------------------------------------------------------------------------

def fp8_tile(rng, rows, block, exps):
    return [[random_element(rng, MXFP8) for _ in range(block)] for _ in range(rows)], exps


@pytest.mark.parametrize("in_masked", [0, 1])
def test_post_fp8_input_exact(in_masked):
    block = 8
    rng = random.Random(80 + in_masked)
    exps = [-128, -125, -120, -119, 0, 5, 126, 127]
    rows, _ = fp8_tile(rng, 8, block, exps)
    rows[0][0] = rows[3][1] = 0xFF
    image = {}
    for offset, word in enumerate(mx_tile(MXFP8, rows, exps, block)):
        image[offset] = word
    cmd = encode_post(rows=8, blocks=1, in_base=0, out_base=100, out_fmt=OUT_FI32,
                      out_pitch_k=32, in_fp8=1, in_masked=in_masked)
    values = run_command(image, cmd, block, post)
    for r in range(8):
        for i in range(block):
            code = rows[r][i]
            if in_masked and code == 0xFF:
                assert values[r][i] == FI32_MASK
            else:
                assert values[r][i] == encode(e4m3_exact(code) * TWO ** exps[r])
    assert unpack_fi32_tile([image[100 + w] for w in range(32)], 8, block) == values


@pytest.mark.parametrize("out_masked", [0, 1])
def test_post_fi32_mask_codes_to_fp8(out_masked):
    block = 8
    rng = random.Random(90)
    rows = []
    for r in range(8):
        row = [encode(Fraction(rng.randint(-10 ** 6, 10 ** 6), rng.randint(1, 10 ** 4))
                      * TWO ** rng.randint(-100, 100)) for _ in range(block)]
        row[r] = FI32_MASK
        rows.append(row)
    rows[7] = [FI32_MASK] * block
    image = {}
    fields = fi32_row_tiles(image, 0, rows, block)
    cmd = encode_post(rows=8, blocks=1, out_base=200, out_fmt=OUT_MXFP8, in_fi32=1,
                      out_masked=out_masked, **fields)
    run_command(image, cmd, block, post)
    elems, exps = read_mx_tensor(image, 200, 0, 0, MXFP8, 8, 1, block)
    for r in range(8):
        check_fp8_block(exps[r][0], elems[r][0], [fi32_exact(w) for w in rows[r]])
    assert (exps[7][0], elems[7][0]) == (-128, [0xFF] * block)


def test_post_fp8_round_trip():
    block = 8
    rng = random.Random(95)
    codes = [c for c in range(256) if c not in (0x7F, 0x80, 0xFF)]
    rows = [[0x7E] + [rng.choice(codes) for _ in range(block - 1)] for _ in range(8)]
    exps = [-119, -100, -1, 0, 1, 64, 126, 127]
    image = {}
    for offset, word in enumerate(mx_tile(MXFP8, rows, exps, block)):
        image[offset] = word
    cmd = encode_post(rows=8, blocks=1, in_base=0, out_base=100, out_fmt=OUT_MXFP8,
                      in_fp8=1, in_masked=1)
    run_command(image, cmd, block, post)
    assert [image[100 + w] for w in range(9)] == [image[w] for w in range(9)]


@pytest.mark.parametrize("combine", [1, 2])
def test_post_fp8_combine(combine):
    block = 8
    rng = random.Random(100 + combine)
    ints = [[rng.randint(-128, 127) for _ in range(block)] for _ in range(8)]
    int_exps = [rng.randint(-20, 20) for _ in range(8)]
    ints[2][2] = -128
    codes, code_exps = fp8_tile(rng, 8, block, [-128, -121, -3, 0, 0, 4, 100, 127])
    codes[1][1] = 0xFF
    image = {}
    for offset, word in enumerate(mx_tile(MXINT8, ints, int_exps, block)):
        image[offset] = word
    for offset, word in enumerate(mx_tile(MXFP8, codes, code_exps, block)):
        image[300 + offset] = word
    cmd = encode_post(rows=8, blocks=1, in_base=0, out_base=100, out_fmt=OUT_FI32,
                      out_pitch_k=32, in_masked=1, combine=combine, comb_fp8=1, aux_a=300)
    values = run_command(image, cmd, block, post)
    for r in range(8):
        for i in range(block):
            if ints[r][i] == -128:
                assert values[r][i] == FI32_MASK
                continue
            v = ints[r][i] * TWO ** int_exps[r]
            t = value(encode(e4m3_exact(codes[r][i]) * TWO ** code_exps[r]))
            assert values[r][i] == encode(v * t if combine == 1 else v + t)


def test_post_int8_to_fp8_output():
    block = 8
    rng = random.Random(110)
    ints = [[rng.randint(-128, 127) for _ in range(block)] for _ in range(8)]
    exps = [-128, -120, -20, 0, 3, 110, 126, 127]
    ints[4] = [0] * block
    image = {}
    for offset, word in enumerate(mx_tile(MXINT8, ints, exps, block)):
        image[offset] = word
    cmd = encode_post(rows=8, blocks=1, in_base=0, out_base=100, out_fmt=OUT_MXFP8,
                      scale_mode=3, scale_arg=encode(Fraction(3, 7)))
    run_command(image, cmd, block, post)
    elems, out_exps = read_mx_tensor(image, 100, 0, 0, MXFP8, 8, 1, block)
    for r in range(8):
        scaled = [encode(m * TWO ** exps[r] * value(encode(Fraction(3, 7)))) for m in ints[r]]
        check_fp8_block(out_exps[r][0], elems[r][0], [value(w) for w in scaled])


# ----------------------------------------------------------------------------
# REDUCE
# ----------------------------------------------------------------------------

def fp8_rows_tensor(image, rows, kblocks, block, rng, exps_choice):
    codes = [[[random_element(rng, MXFP8) for _ in range(block)] for _ in range(kblocks)]
             for _ in range(rows)]
    exps = [[rng.choice(exps_choice) for _ in range(kblocks)] for _ in range(rows)]
    write_mx_tensor(image, 0, 1 + block, kblocks * (1 + block), MXFP8, codes, exps, block)
    return codes, exps, dict(in_base=0, in_pitch_k=1 + block, in_pitch_g=kblocks * (1 + block),
                             rows=rows, blocks=kblocks)


def reduce_reference(codes, exps, kind, masked):
    results = []
    for row, row_exps in zip(codes, exps):
        if kind == 0:
            live = [e4m3_exact(c) * TWO ** x for block, x in zip(row, row_exps)
                    for c in block if not (masked and c == 0xFF)]
            results.append(encode(max(live)) if live else FI32_MASK)
            continue
        acc = FI32_ZERO
        for block, x in zip(row, row_exps):
            kept = [c for c in block if not (masked and c == 0xFF)]
            ints, exp = array_block_reference("fp8", kept, x)
            if kind == 1:
                acc = encode(value(acc) + sum(ints) * TWO ** exp)
            else:
                acc = encode(value(acc) + sum(n * n for n in ints) * TWO ** (2 * exp))
        results.append(acc)
    return results


@pytest.mark.parametrize("kind", [0, 1, 2])
@pytest.mark.parametrize("masked", [0, 1])
def test_reduce_fp8(kind, masked):
    block = 8
    rng = random.Random(120 + 3 * kind + masked)
    image = {}
    codes, exps, fields = fp8_rows_tensor(image, 10, 3, block, rng,
                                          [-128, -125, -119, -5, 0, 7, 120, 127])
    codes[0] = [[0xFF] * block] * 3
    codes[1][1] = [0xFF] + [0x01] * (block - 1)
    write_mx_tensor(image, 0, 1 + block, 3 * (1 + block), MXFP8, codes, exps, block)
    cmd = encode_reduce(kind=kind, in_fp8=1, in_masked=masked, out_base=1000, **fields)
    got = run_command(image, cmd, block, reduce_command)
    assert got == reduce_reference(codes, exps, kind, masked)
    if masked:
        assert got[0] == (FI32_MASK if kind == 0 else FI32_ZERO)


def test_reduce_sum_of_squares_at_the_exponent_limits():
    block = 8
    top = [[0x7E] * block]
    small = [[0x01] + [0] * (block - 1)]
    for codes, x, expected in ((top, 127, 0x7F7FFFFF), (small, -128, FI32_ZERO)):
        image = {}
        write_mx_tensor(image, 0, 1 + block, 1 + block, MXFP8, [codes], [[x]], block)
        cmd = encode_reduce(kind=2, in_fp8=1, rows=1, blocks=1, in_base=0, out_base=100)
        got = run_command(image, cmd, block, reduce_command)
        assert got == [expected] == reduce_reference([codes], [[x]], 2, 0)


def test_reduce_sum_matches_tmatmul():
    block = 8
    rng = random.Random(130)
    image = {}
    codes, exps, fields = fp8_rows_tensor(image, 6, 4, block, rng, [-128, -10, 0, 3, 127])
    sums = run_command(image, encode_reduce(kind=1, in_fp8=1, out_base=2000, **fields),
                       block, reduce_command)
    ones = [[[1] * block for _ in range(4)]]
    mm = layout(6, 1, 4, MXFP8, MXINT8, block)
    image = {}
    place_operands(image, mm, codes, exps, ones, [[0] * 4], block)
    out = tmatmul(image, mm, block)
    assert sums == [row[0] for row in out]


# ----------------------------------------------------------------------------
# TMU
# ----------------------------------------------------------------------------

def append_reference(old_row, old_exp, dst_fp8, new_element, new_exp, src_fp8, position):
    fmt_old = MXFP8 if dst_fp8 else MXINT8
    fmt_new = MXFP8 if src_fp8 else MXINT8
    exact = [element_value(fmt_old, e) * TWO ** old_exp for e in old_row]
    exact[position] = element_value(fmt_new, new_element) * TWO ** new_exp
    values = [value(encode(v)) for v in exact]
    return values


@pytest.mark.parametrize("src_fp8", [0, 1])
@pytest.mark.parametrize("dst_fp8", [0, 1])
def test_v_append_formats(src_fp8, dst_fp8):
    block = 8
    rng = random.Random(140 + 2 * src_fp8 + dst_fp8)
    dst_fmt = MXFP8 if dst_fp8 else MXINT8
    src_fmt = MXFP8 if src_fp8 else MXINT8
    for trial in range(60):
        rows = rng.randint(1, block)
        old = [[random_element(rng, dst_fmt) for _ in range(block)] for _ in range(block)]
        if trial % 5 == 0:
            old[0] = [0] * block
        old_exps = [random_exponent(rng) for _ in range(block)]
        if trial % 5 == 0:
            old_exps[0] = -128
        source = [random_element(rng, src_fmt) for _ in range(block)]
        src_exp = rng.choice([random_exponent(rng), old_exps[0] + rng.randint(-4, 4)])
        src_exp = max(-128, min(127, src_exp))
        position = rng.randrange(block)
        image = {}
        for offset, word in enumerate(mx_tile(dst_fmt, old, old_exps, block)):
            image[offset] = word
        for offset, word in enumerate(mx_tile(src_fmt, [source], [src_exp], block)):
            image[100 + offset] = word
        cmd = encode_tmu(kind=2, src_base=100, rows=rows, dst_base=0, dst_row=position,
                         count1=1, count2=1, src_fp8=src_fp8, dst_fp8=dst_fp8)
        run_command(image, cmd, block, tmu)
        elems, exps = read_mx_tensor(image, 0, 0, 0, dst_fmt, block, 1, block)
        for c in range(block):
            if c >= rows:
                assert (elems[c][0], exps[c][0]) == (old[c], old_exps[c])
                continue
            values = append_reference(old[c], old_exps[c], dst_fp8, source[c], src_exp,
                                      src_fp8, position)
            if dst_fp8:
                check_fp8_block(exps[c][0], elems[c][0], values)
            else:
                assert (exps[c][0], elems[c][0]) == int8_requant_reference(values)


def test_v_append_into_zero_filled_fp8_block():
    block = 8
    image = {}
    for offset, word in enumerate(mx_tile(MXFP8, [[0x11] * block], [5], block)):
        image[200 + offset] = word
    for offset, word in enumerate(mx_tile(MXFP8, [[0x7E] * block] * 2, [0, 0], block)):
        image[offset] = word
    run_command(image, encode_tmu(kind=1, rows=2, dst_base=0, count1=1, count2=1), block, tmu)
    run_command(image, encode_tmu(kind=2, src_base=200, rows=2, dst_base=0, dst_row=3,
                                  count1=1, count2=1, src_fp8=1, dst_fp8=1), block, tmu)
    elems, exps = read_mx_tensor(image, 0, 0, 0, MXFP8, 2, 1, block)
    # 0x11 is 1.125 x 2^-5 at X = 5, so 1.125 x 2^0: X = 0 - 8, code 0x79
    assert exps == [[-8], [-8]]
    assert elems == [[[0, 0, 0, 0x79, 0, 0, 0, 0]]] * 2


def test_copy_carries_every_e4m3_code():
    block = 32
    rows = [[8 * r + i % 8 + 64 * (i // 8) & 0xFF for i in range(block)] for r in range(8)]
    assert sorted(c for row in rows for c in row) == list(range(256))
    image = {}
    for offset, word in enumerate(mx_tile(MXFP8, rows, [127, -128, 0, 1, 2, 3, 4, 5], block)):
        image[offset] = word
    run_command(image, encode_tmu(kind=1, rows=32, dst_base=100, count1=1, count2=1), block,
                tmu)
    run_command(image, encode_tmu(kind=0, src_base=0, rows=8, dst_base=100, dst_row=8,
                                  count1=1, count2=1), block, tmu)
    assert [image[100 + 1 + 8 + r] for r in range(8)] == [image[1 + r] for r in range(8)]
    assert (image[100] >> 64) & ((1 << 64) - 1) == image[0] & ((1 << 64) - 1)
