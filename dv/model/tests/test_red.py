# ============================================================================
# test_red.py  REDUCE, the function stage and the table load
# ============================================================================

import pytest

from cprmodel.commands import (MALFORMED, OK, OP_POST, OP_REDUCE, TABLE_REGION, decode,
                               encode, encode_post, encode_reduce, encode_tmatmul)
from cprmodel.formats import FI32_MASK, FI32_MAX_POS, FI32_ZERO, fi32_pack
from cprmodel.lut import (FUNC_EXP, FUNC_RECIP, FUNC_RSQRT, FUNC_SILU, items_to_words,
                          load_tables, pack_items, table_words)
from cprmodel.npu import ModelError, Npu
from cprmodel.ppa import post, tmatmul_command
from cprmodel.red import reduce_command
from cprmodel.tmatmul import MXINT8, OUT_FI32, mx_tile, write_mx_tensor

ONE = 0xEA400000          # 2^22 x 2^-22
TABLES = load_tables()


def mx_row_tensor(image, base, rows, block=32):
    """rows lists, per row, the (exponent, elements) of each block."""
    kblocks = len(rows[0])
    elems = [[list(elements) + [0] * (block - len(elements)) for _, elements in row]
             for row in rows]
    exps = [[exp for exp, _ in row] for row in rows]
    pitch_k = 1 + block
    pitch_g = kblocks * pitch_k
    write_mx_tensor(image, base, pitch_k, pitch_g, MXINT8, elems, exps, block)
    return dict(in_base=base, in_pitch_k=pitch_k, in_pitch_g=pitch_g, rows=len(rows),
                blocks=kblocks)


def run_reduce(rows, kind, masked=0, block=32):
    image = {}
    fields = mx_row_tensor(image, 0, rows, block)
    fields.update(kind=kind, in_fi32=0, in_masked=masked, out_base=4000)
    return reduce_command(image, fields, block), image


# ----------------------------------------------------------------------------
# Max
# ----------------------------------------------------------------------------

def test_max_leaves_masked_values_out():
    # 5 x 2^0 and 12 x 2^-1 = 6, the -128 elements masked
    row = [(0, [-128, 5, -3]), (-1, [12, -128])]
    # A fully masked row, with and without in_masked
    dead = [(0, [-128] * 32), (3, [-128] * 32)]
    results, _ = run_reduce([row, dead], 0, masked=1)
    assert results == [0xEC600000, FI32_MASK]
    results, _ = run_reduce([row, dead], 0, masked=0)
    # -128 x 2^0 is -2^23 x 2^-16
    assert results == [0xEC600000, 0xF0800000]


def test_max_of_negative_and_zero_rows():
    results, _ = run_reduce([[(5, [-1, -2] + [-3] * 30)], [(9, [0] * 32)]], 0)
    assert results == [fi32_pack(-(1 << 23), -18), FI32_ZERO]


def test_max_of_fi32_input():
    block = 32
    image = {}
    # Row 0: the mask code, 3, and an unnormalized 1 x 2^1 (= 2)
    # Row 1: every value the mask code
    words = [FI32_MASK, fi32_pack(3 << 21, -21), fi32_pack(1, 1)] + [FI32_MASK] * 29
    from cprmodel.tmatmul import fi32_tile
    for offset, word in enumerate(fi32_tile([words, [FI32_MASK] * 32], block)):
        image[100 + offset] = word
    fields = dict(in_base=100, in_pitch_k=128, in_pitch_g=128, rows=2, blocks=1, kind=0,
                  in_fi32=1, in_masked=0, out_base=300)
    assert reduce_command(image, fields, block) == [fi32_pack(3 << 21, -21), FI32_MASK]


# ----------------------------------------------------------------------------
# Sum and sum of squares
# ----------------------------------------------------------------------------

def test_sum_rounds_after_each_block():
    # 2^20, then 8 x 2^-4 = 0.5 (exact), then four blocks of 2^-4 that each
    # round away; summed exactly and rounded once it would be 2^20 + 0.75
    row = [(20, [1]), (-4, [1] * 8)] + [(-4, [1])] * 4
    results, _ = run_reduce([row], 1)
    assert results == [0xFE400002]
    assert results != [fi32_pack((1 << 22) + 3, -2)]


def test_sum_is_exact_within_a_block():
    # 127 - 127 + 1 = 1 exactly, then 32 x 127 x 2^-3 = 508
    row = [(0, [127, -127, 1]), (-3, [127] * 32)]
    results, _ = run_reduce([row], 1)
    assert results == [fi32_pack(509 << 14, -14)]


def test_sum_skips_masked_elements_and_dead_rows():
    row = [(0, [-128, 3])]
    dead = [(0, [-128] * 32)]
    masked, _ = run_reduce([row, dead], 1, masked=1)
    plain, _ = run_reduce([row, dead], 1, masked=0)
    assert masked == [fi32_pack(3 << 21, -21), FI32_ZERO]
    assert plain == [fi32_pack(-125 << 16, -16), fi32_pack(-(1 << 23), -11)]


def test_sum_of_squares():
    # 3^2 + 4^2 = 25 at 2 x -3
    results, _ = run_reduce([[(-3, [3, -4])]], 2)
    assert results == [0xE8640000]


def test_sum_of_squares_underflow():
    # 2^-200 and 2^-130 are below the range and round to zero; 2^-128 is the
    # smallest step, and 2^-130 added to it rounds away
    results, _ = run_reduce([[(-100, [1]), (-65, [1])],
                             [(-64, [1]), (-65, [1])],
                             [(-65, [2]), (-100, [0])]], 2)
    assert results == [FI32_ZERO, 0x80000001, 0x80000001]


def test_sum_of_squares_overflow_saturates_and_stays():
    # 32 x 127^2 x 2^200 saturates; subtracting nothing brings it back
    results, _ = run_reduce([[(100, [127] * 32), (0, [-1])]], 2)
    assert results == [FI32_MAX_POS]


def test_vector_lanes_past_the_last_row_are_zero():
    rows = [[(0, [r + 1])] for r in range(10)]
    _, image = run_reduce(rows, 1)
    assert sorted(a for a in image if a >= 4000) == [4000, 4001]
    for lane in range(2, 8):
        assert (image[4001] >> (32 * lane)) & 0xFFFFFFFF == 0
    assert image[4001] & 0xFFFFFFFF == fi32_pack(9 << 19, -19)


def test_reduced_build_vector():
    rows = [[(0, [r + 1])] for r in range(5)]
    results, image = run_reduce(rows, 1, block=8)
    assert sorted(a for a in image if a >= 4000) == [4000, 4001, 4002]
    assert image[4002] >> 32 == 0 and image[4002] & 0xFFFFFFFF == results[4]


# ----------------------------------------------------------------------------
# Decoder
# ----------------------------------------------------------------------------

def base_reduce(**changes):
    fields = dict(core=1, kind=1, rows=40, blocks=2, in_base=1000, in_pitch_k=33,
                  in_pitch_g=66, out_base=3000)
    fields.update(changes)
    return encode_reduce(**fields)


def test_reduce_checks():
    assert decode(base_reduce()).status == OK
    for changes in [dict(kind=3), dict(in_fi32=1), dict(in_fi32=1, kind=2), dict(rows=0),
                    dict(rows=4097), dict(blocks=0), dict(blocks=129), dict(in_pitch_k=32),
                    dict(in_pitch_g=32), dict(out_base=16380),
                    dict(in_base=16384 - 66 - 8)]:
        assert decode(base_reduce(**changes)).status == MALFORMED, changes
    assert decode(base_reduce(in_fi32=1, kind=0, in_pitch_k=128, in_pitch_g=256)).status == OK
    assert decode(base_reduce(in_fi32=1, kind=0, in_pitch_k=127, in_pitch_g=256)).status \
        == MALFORMED
    assert decode(base_reduce(out_base=16379)).status == OK
    assert decode(base_reduce(core=1), 8).status == MALFORMED


def test_reduce_regions():
    decoded = decode(base_reduce())
    assert decoded.read_ranges == [(1000, 1000 + 66 + 33 + 8)]
    assert decoded.write_ranges == [(3000, 3004)]
    assert decoded.writes == 1 << 5 and decoded.reads == (1 << 1) | (1 << 2)


def table_load(**changes):
    fields = dict(table_load=1, func=FUNC_SILU, rows=1, blocks=1, in_base=1020, out_fmt=2)
    fields.update(changes)
    return encode_post(**fields)


def test_table_load_reads_the_function_word_count():
    for func, words in [(FUNC_EXP, 1), (FUNC_RECIP, 1), (FUNC_RSQRT, 2), (FUNC_SILU, 6)]:
        load = decode(table_load(func=func))
        assert load.status == OK
        assert load.read_ranges == [(1020, 1019 + words)]
        assert load.writes == 1 << TABLE_REGION
        assert load.reads == (1 << 1) | ((1 << 2) if words > 4 else 0)
    assert decode(table_load(in_base=20), 8).read_ranges == [(20, 43)]
    assert decode(table_load(in_base=16378)).status == OK
    assert decode(table_load(in_base=16379)).status == MALFORMED


def test_table_load_checks():
    for changes in [dict(func=0), dict(func=5), dict(core=1), dict(out_fmt=0),
                    dict(out_fmt=1), dict(out_fmt=3)]:
        assert decode(table_load(**changes)).status == MALFORMED, changes
    # The other fields are not used and not checked
    for changes in [dict(rows=0), dict(blocks=0), dict(in_pitch_k=1), dict(bias_mode=1,
                    bias_arg=16383), dict(out_base=16383, out_pitch_g=9000)]:
        assert decode(table_load(**changes)).status == OK, changes
    assert decode(table_load(core=1), 8).status == MALFORMED


def test_function_reads_the_table_region():
    cmd = encode(OP_POST, rows=1, blocks=1, func=FUNC_RSQRT, out_fmt=0, in_base=0,
                 out_base=100)
    assert decode(cmd).reads & (1 << TABLE_REGION)
    assert not decode(encode(OP_POST, rows=1, blocks=1, out_base=100)).reads & \
        (1 << TABLE_REGION)
    assert decode(encode(OP_REDUCE, rows=1, blocks=1)).status == OK


# ----------------------------------------------------------------------------
# Function stage
# ----------------------------------------------------------------------------

def post_values(elements, exp, tables, **controls):
    block = 32
    image = {}
    for offset, word in enumerate(mx_tile(MXINT8, [elements], [exp], block)):
        image[offset] = word
    fields = dict(in_base=0, in_pitch_k=33, in_pitch_g=33, rows=1, blocks=1, in_fi32=0,
                  in_masked=1, out_fmt=OUT_FI32, out_masked=0, out_base=200,
                  out_pitch_k=128, out_pitch_g=128, table_load=0, func=0, bias_mode=0,
                  bias_negate=0, bias_arg=0, scale_mode=0, scale_arg=0, combine=0,
                  aux_a=0, aux_b=0)
    fields.update(controls)
    if fields["combine"]:
        for offset, word in enumerate(mx_tile(MXINT8, [[3] * block], [0], block)):
            image[500 + offset] = word
        fields["aux_a"] = 500
    return post(image, fields, block, tables)[0]


def test_function_after_bias_before_combine():
    # (1 - 1) -> exp -> 1.0 -> x 3
    out = post_values([1, -128], 0, TABLES, func=FUNC_EXP, bias_mode=3,
                      bias_arg=fi32_pack(-(1 << 22), -22), combine=1)
    assert out[0] == fi32_pack(3 << 21, -21)
    # The mask code gives an exponential of zero, and zero times 3 is zero
    assert out[1] == FI32_ZERO
    # 0 - 1 -> exp(-1), then x 3: not 1.0 x 3
    assert out[2] not in (fi32_pack(3 << 21, -21), FI32_ZERO)


def test_function_special_inputs_in_the_stage():
    for func, want_mask, want_zero in [(FUNC_EXP, FI32_ZERO, ONE),
                                       (FUNC_RECIP, FI32_MASK, FI32_MAX_POS),
                                       (FUNC_RSQRT, FI32_MASK, FI32_MAX_POS),
                                       (FUNC_SILU, FI32_MASK, FI32_ZERO)]:
        out = post_values([-128, 0], 0, TABLES, func=func)
        assert out[:2] == [want_mask, want_zero], func
    # 1 / 4 and 1 / sqrt(4) are exact
    assert post_values([4], 0, TABLES, func=FUNC_RECIP)[0] == fi32_pack(1 << 22, -24)
    assert post_values([4], 0, TABLES, func=FUNC_RSQRT)[0] == fi32_pack(1 << 22, -23)


def test_lookup_before_load_is_a_model_error():
    npu = Npu(32)
    cmd = decode(encode_post(rows=1, blocks=1, func=FUNC_EXP, in_base=0, out_base=100,
                             out_fmt=OUT_FI32))
    with pytest.raises(ModelError):
        npu.execute(cmd)


@pytest.mark.parametrize("block", [32, 8])
def test_table_load_from_gbuf_words(block):
    npu = Npu(block)
    words = items_to_words(pack_items(FUNC_RECIP, TABLES[FUNC_RECIP]), block)
    assert len(words) == table_words(FUNC_RECIP, block)
    for offset, word in enumerate(words):
        npu.gbuf[40 + offset] = word
    npu.execute(decode(encode_post(table_load=1, func=FUNC_RECIP, rows=1, blocks=1,
                                   in_base=40, out_fmt=2), block))
    assert npu.tables[FUNC_RECIP] == TABLES[FUNC_RECIP]
    assert FUNC_EXP not in npu.tables


def test_reload_replaces_the_table():
    npu = Npu(32)
    damaged = pack_items(FUNC_EXP, TABLES[FUNC_EXP])
    damaged[0] = (damaged[0] & ~0xFFFF) | 0x4000
    for addr, items in ((40, pack_items(FUNC_EXP, TABLES[FUNC_EXP])), (60, damaged)):
        npu.gbuf[addr] = items_to_words(items)[0]
    for addr in (40, 60):
        npu.execute(decode(encode_post(table_load=1, func=FUNC_EXP, rows=1, blocks=1,
                                       in_base=addr, out_fmt=2)))
    assert npu.tables[FUNC_EXP].base[0] == 0x4000


# ----------------------------------------------------------------------------
# A fully masked row through the softmax chain
# ----------------------------------------------------------------------------

def test_masked_row_through_softmax():
    block = 32
    image = {}
    # Two queries at positions 0 and 1 against keys from position 1: query 0
    # sees no key, query 1 sees key 1 alone. All operands are zero, so the
    # visible score is 0.
    zero = [[[0] * block] for _ in range(32)]
    exps = [[0] for _ in range(32)]
    write_mx_tensor(image, 0, 33, 33, MXINT8, zero[:2], exps[:2], block)
    write_mx_tensor(image, 100, 33, 33, MXINT8, zero, exps, block)
    mm = decode(encode_tmatmul(m=2, k=1, init=1, init_a=0, init_b=1, out_fmt=OUT_FI32,
                               in0_base=0, in0_pitch_k=33, in0_pitch_g=33, in1_pitch_k=33,
                               in1_pitch_g=33, out_pitch_k=128, out_pitch_g=128,
                               seg0_n=32, seg0_in1_base=100, seg0_out_base=200)).fields
    scores = tmatmul_command(image, mm, block)[0]
    assert scores[0] == [FI32_MASK] * 32
    assert scores[1] == [FI32_ZERO] + [FI32_MASK] * 31

    # Row maximum: the mask code for the dead row
    maxima = reduce_command(image, dict(kind=0, in_fi32=1, in_masked=0, rows=2, blocks=1,
                                        in_base=200, in_pitch_k=128, in_pitch_g=128,
                                        out_base=400), block)
    assert maxima == [FI32_MASK, FI32_ZERO]

    # exp(score - max) to MXINT8: every value of the dead row is exactly zero
    probs = decode(encode_post(rows=2, blocks=1, in_fi32=1, out_fmt=0, func=FUNC_EXP,
                               bias_mode=2, bias_negate=1, bias_arg=400, in_base=200,
                               in_pitch_k=128, in_pitch_g=128, out_base=500, out_pitch_k=33,
                               out_pitch_g=33)).fields
    values = post(image, probs, block, TABLES)
    assert values[0] == [FI32_ZERO] * 32
    assert values[1] == [ONE] + [FI32_ZERO] * 31
    assert (image[500] & 0xFFFF) == 0xFA80    # exponents -128 and -6

    # Row sum: zero for the dead row, 64 x 2^-6 = 1 for the other
    sums = reduce_command(image, dict(kind=1, in_fi32=0, in_masked=0, rows=2, blocks=1,
                                      in_base=500, in_pitch_k=33, in_pitch_g=33,
                                      out_base=600), block)
    assert sums == [FI32_ZERO, ONE]
