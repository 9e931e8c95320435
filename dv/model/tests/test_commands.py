# ============================================================================
# test_commands.py  Encoders, decoder checks and region sets
# ============================================================================

import random

import pytest

from cprmodel.commands import (FIELDS, MALFORMED, OK, OP_DMA, OP_FENCE, OP_JOB, OP_POST,
                               OP_REDUCE, OP_SYNC, OP_TMATMUL, OP_TMU, TABLE_REGION,
                               decode, encode, encode_dma, encode_fence,
                               encode_job, encode_tmatmul, get_bits, set_bits)
from cprmodel.tmatmul import MXINT4, OUT_FI32, OUT_NONE, TmatmulFields


def base_tmatmul(**changes):
    fields = dict(m=45, n=37, k=3, in0_base=0, in0_pitch_k=33, in0_pitch_g=99,
                  in1_base=200, in1_pitch_k=33, in1_pitch_g=99, out_base=1000,
                  out_pitch_k=33, out_pitch_g=66)
    fields.update(changes)
    return TmatmulFields(**fields)


VALID = {
    OP_JOB: encode_job(5, irq=1),
    OP_FENCE: encode_fence(1),
    OP_DMA: encode_dma(1, 0xAB_1234_5678, 100, 1000, 2, 3, 4096, 8192, 40, 80),
    OP_TMATMUL: encode_tmatmul(base_tmatmul()),
    OP_POST: encode(OP_POST, rows=4, blocks=2, in_pitch_k=33, out_pitch_k=33, out_base=500),
    OP_REDUCE: encode(OP_REDUCE, rows=4, blocks=2, in_pitch_k=33, out_base=900),
    OP_TMU: encode(OP_TMU, rows=4, count1=1, count2=1, dst_base=100),
    OP_SYNC: encode(OP_SYNC, wait=0, sync_id=3, peer=2),
}


# ----------------------------------------------------------------------------
# Encoding round trip
# ----------------------------------------------------------------------------

def test_field_positions():
    cmd = encode_dma(1, 0xAB_1234_5678, 0x1234, 77, 5, 6, 0x11223344, 0x55667788, 9, 10)
    assert len(cmd) == 64
    assert cmd[0] == OP_DMA and cmd[1] == 0x01
    assert cmd[4:8] == bytes.fromhex("78563412") and cmd[8] == 0xAB
    assert cmd[12:14] == bytes.fromhex("3412")
    assert int.from_bytes(cmd[20:24], "little") == (6 << 16) | 5
    assert int.from_bytes(cmd[32:36], "little") == (10 << 16) | 9
    job = encode_job(0xBEEF, irq=1)
    assert job[:8] == bytes([1, 1, 0, 0, 0xEF, 0xBE, 0, 0])
    tm = encode_tmatmul(base_tmatmul(in1_fmt=MXINT4, out_fmt=OUT_FI32, in0_stat=1))
    assert get_bits(tm, 0, 14, 1) == 1 and get_bits(tm, 0, 15, 2) == 1
    assert get_bits(tm, 7, 13, 1) == 1 and get_bits(tm, 7, 16, 16) == 200
    assert get_bits(tm, 8, 0, 16) == 1000 and get_bits(tm, 1, 16, 8) == 3


@pytest.mark.parametrize("opcode", sorted(FIELDS))
def test_round_trip(opcode):
    rng = random.Random(opcode)
    for _ in range(200):
        values = {name: rng.randrange(1 << width) for name, _, _, width in FIELDS[opcode]}
        decoded = decode(encode(opcode, **values))
        assert decoded.opcode == opcode
        assert decoded.fields == values


# ----------------------------------------------------------------------------
# Malformed and unsupported
# ----------------------------------------------------------------------------

def test_valid_commands():
    for opcode in (OP_JOB, OP_FENCE, OP_DMA, OP_TMATMUL, OP_POST, OP_REDUCE, OP_TMU, OP_SYNC):
        assert decode(VALID[opcode]).status == OK, opcode


@pytest.mark.parametrize("opcode", sorted(VALID))
def test_every_reserved_bit(opcode):
    used = [0] * 16
    used[0] = 0xFF
    for _, dword, lsb, width in FIELDS[opcode]:
        used[dword] |= ((1 << width) - 1) << lsb
    checked = 0
    for dword in range(16):
        for bit in range(32):
            if not (used[dword] >> bit) & 1:
                bad = set_bits(VALID[opcode], dword, bit, 1, 1)
                assert decode(bad).status == MALFORMED, (dword, bit)
                checked += 1
    assert checked > 0


@pytest.mark.parametrize("opcode", [0x00, 0x09, 0x10, 0x80, 0xFF])
def test_unknown_opcode(opcode):
    assert decode(bytes([opcode]) + bytes(63)).status == MALFORMED


def test_job_and_dma_ranges():
    assert decode(encode_job(0)).status == MALFORMED
    assert decode(encode_job(65535)).status == OK
    assert decode(encode_dma(0, 0, 0, 0)).status == MALFORMED
    assert decode(encode_dma(0, 0, 0, 32, count1=0)).status == MALFORMED
    assert decode(encode_dma(0, 0, 0, 32, count2=0)).status == MALFORMED
    # Last word exactly at the end of the gbuf, then one beyond
    assert decode(encode_dma(0, 0, 16383, 32)).status == OK
    assert decode(encode_dma(0, 0, 16383, 33)).status == MALFORMED
    assert decode(encode_dma(0, 0, 16384, 1)).status == MALFORMED
    assert decode(encode_dma(1, 0, 100, 64, 2, 2, 0, 0, 8000, 200)).status == OK
    assert decode(encode_dma(1, 0, 100, 64, 3, 2, 0, 0, 8200, 200)).status == MALFORMED
    # Reduced build: 2,048 words of 8 bytes
    assert decode(encode_dma(0, 0, 2040, 64), 8).status == OK
    assert decode(encode_dma(0, 0, 2040, 65), 8).status == MALFORMED


def test_tmatmul_ranges():
    cases = [
        (dict(m=0), MALFORMED), (dict(m=4097), MALFORMED), (dict(k=0), MALFORMED),
        (dict(k=129), MALFORMED), (dict(n=0), MALFORMED), (dict(n=4097), MALFORMED),
        (dict(out_fmt=3), OK), (dict(in0_pitch_k=32), MALFORMED),
        (dict(in0_pitch_g=32), MALFORMED), (dict(in1_pitch_g=32), MALFORMED),
        (dict(out_pitch_g=32), MALFORMED), (dict(out_pitch_k=32), MALFORMED),
        (dict(out_base=16300), MALFORMED), (dict(in1_base=16300), MALFORMED),
        (dict(in0_base=0xFFFF), MALFORMED),
        (dict(in1_fmt=MXINT4, in1_pitch_k=17, in1_pitch_g=17), OK),
        (dict(in1_fmt=MXINT4, in1_pitch_k=16, in1_pitch_g=17), MALFORMED),
        (dict(out_fmt=OUT_FI32, out_pitch_k=128, out_pitch_g=256, out_base=2000), OK),
        (dict(out_fmt=OUT_FI32, out_pitch_k=127, out_pitch_g=256, out_base=2000), MALFORMED),
        (dict(out_fmt=OUT_NONE, out_pitch_k=0, out_pitch_g=0, out_base=0), OK),
        (dict(k=1, in0_pitch_k=0, in1_pitch_k=0), OK),
        (dict(m=32, in0_pitch_g=0, out_pitch_g=0), OK),
        (dict(m=32, n=20, in0_pitch_k=33, in1_pitch_k=21, in1_pitch_g=0), OK),
        (dict(m=32, n=20, in0_pitch_k=33, in1_pitch_k=20, in1_pitch_g=0), MALFORMED),
    ]
    for changes, status in cases:
        assert decode(encode_tmatmul(base_tmatmul(**changes))).status == status, changes

    cmd = encode_tmatmul(base_tmatmul())
    for (dword, lsb, width, value), status in [
        ((0, 11, 2, 3), MALFORMED), ((1, 13, 3, 5), MALFORMED), ((1, 29, 2, 3), MALFORMED),
        ((0, 9, 2, 3), MALFORMED), ((9, 0, 13, 5), MALFORMED), ((10, 0, 16, 7), MALFORMED),
        ((0, 11, 2, 1), OK), ((0, 11, 2, 2), MALFORMED), ((1, 13, 3, 1), OK),
        ((1, 24, 2, 3), OK), ((1, 26, 1, 1), OK), ((1, 27, 2, 3), OK),
        ((1, 29, 2, 2), OK), ((7, 14, 1, 1), MALFORMED), ((0, 8, 1, 1), OK),
        ((0, 17, 1, 1), OK), ((1, 24, 2, 1), OK),
    ]:
        assert decode(set_bits(cmd, dword, lsb, width, value)).status == status, (dword, lsb)

    # Partial sum: FI32 tiles at init_base with init_a and init_b as pitches
    partial = set_bits(set_bits(set_bits(set_bits(cmd, 0, 11, 2, 2), 5, 16, 16, 3000),
                                6, 0, 16, 128), 6, 16, 16, 256)
    assert decode(partial).status == OK
    assert decode(partial).read_ranges[-1] == (3000, 3000 + 256 + 128 + 4 * 13 - 1)
    assert decode(set_bits(partial, 6, 0, 16, 127)).status == MALFORMED
    assert decode(set_bits(partial, 5, 16, 16, 16000)).status == MALFORMED

    both = set_bits(set_bits(cmd, 7, 14, 1, 1), 1, 29, 2, 1)
    assert decode(both).status == MALFORMED
    two = set_bits(set_bits(set_bits(cmd, 0, 9, 2, 1), 9, 0, 13, 4), 9, 16, 16, 300)
    two = set_bits(two, 10, 0, 16, 1200)
    assert decode(two).status == OK
    assert decode(set_bits(two, 0, 11, 2, 1)).status == MALFORMED
    assert decode(set_bits(set_bits(cmd, 7, 14, 1, 1), 7, 13, 1, 1)).status == MALFORMED
    assert decode(set_bits(set_bits(cmd, 7, 14, 1, 1), 0, 11, 2, 1)).status == MALFORMED

    # Combine tensor on the output's grid, rotary tables of full tiles
    combine = set_bits(set_bits(cmd, 1, 29, 2, 1), 15, 0, 16, 16384 - 100)
    assert decode(combine).status == MALFORMED
    assert decode(set_bits(combine, 15, 0, 16, 8000)).read_ranges[-1] == (8000, 8000 + 66 + 33 + 14 - 1)
    rotary = set_bits(set_bits(set_bits(cmd, 7, 14, 1, 1), 15, 0, 32, (6000 << 16) | 5000), 6, 0, 32,
                      (100 << 16) | 20)
    assert decode(rotary).read_ranges[-2:] == [(5000, 5000 + 200 + 33 + 32), (6000, 6000 + 200 + 33 + 32)]
    assert decode(set_bits(rotary, 6, 16, 16, 32)).status == MALFORMED

    small = encode_tmatmul(base_tmatmul(m=12, n=10, in0_pitch_k=9, in0_pitch_g=27,
                                        in1_pitch_k=9, in1_pitch_g=27, out_pitch_k=9,
                                        out_pitch_g=18))
    assert decode(small, 8).status == OK
    assert decode(set_bits(small, 0, 8, 1, 1), 8).status == MALFORMED


def test_other_classes():
    post = VALID[OP_POST]
    assert decode(set_bits(post, 1, 0, 13, 0)).status == MALFORMED
    assert decode(set_bits(post, 1, 16, 8, 129)).status == MALFORMED
    assert decode(set_bits(post, 0, 12, 2, 3)).status == OK
    assert decode(set_bits(post, 1, 13, 3, 6)).status == MALFORMED
    assert decode(set_bits(post, 1, 13, 3, 1)).status == OK
    assert decode(set_bits(post, 0, 12, 2, 2)).status == MALFORMED
    assert decode(set_bits(post, 1, 31, 1, 1)).status == MALFORMED
    assert decode(set_bits(post, 1, 29, 2, 2)).status == OK
    assert decode(set_bits(VALID[OP_REDUCE], 0, 9, 2, 3)).status == MALFORMED
    assert decode(set_bits(VALID[OP_REDUCE], 0, 9, 2, 2)).status == OK
    assert decode(set_bits(VALID[OP_TMU], 0, 8, 2, 3)).status == MALFORMED
    assert decode(set_bits(VALID[OP_TMU], 1, 21, 6, 33)).status == MALFORMED
    assert decode(set_bits(VALID[OP_TMU], 3, 0, 16, 0)).status == MALFORMED
    assert decode(encode(OP_SYNC, wait=1, sync_id=2, peer=1)).status == MALFORMED
    assert decode(encode(OP_SYNC, wait=1, sync_id=2)).status == OK


# ----------------------------------------------------------------------------
# Region sets
# ----------------------------------------------------------------------------

def test_region_sets():
    load = decode(encode_dma(0, 0, 500, 30 * 32))
    assert (load.reads, load.writes) == (0, 0b11)
    store = decode(encode_dma(1, 0, 500, 30 * 32, count1=2, gbuf_stride1=3000))
    assert store.write_ranges == [] and store.read_ranges == [(500, 3529)]
    assert (store.reads, store.writes) == (sum(1 << r for r in range(0, 7)), 0)

    tm = decode(encode_tmatmul(base_tmatmul(in0_base=1000, in1_base=5000, out_base=9000)))
    assert tm.read_ranges == [(1000, 1178), (5000, 5170)]
    assert tm.write_ranges == [(9000, 9112)]
    assert tm.reads == (1 << 1) | (1 << 2) | (1 << 9) | (1 << 10)
    assert tm.writes == 1 << 17

    transposed = decode(encode_tmatmul(base_tmatmul(in0_stat=1, out_base=9000)))
    assert transposed.write_ranges == [(9000, 9000 + 66 + 33 + 6 - 1)]

    reduced = decode(encode_dma(0, 0, 60, 16 * 8), 8)
    assert reduced.writes == 0b11

    table = decode(encode(OP_POST, table_load=1, rows=1, blocks=1, func=1, in_base=700,
                          out_fmt=2))
    assert table.writes == 1 << TABLE_REGION
    assert table.reads == 1 << 1
    assert decode(encode_fence()).reads == decode(encode_fence()).writes == 0


def test_rotary_regions_from_table_bases():
    # Rows 101 to 164 are in groups 3 to 5, and the last tile (5, 1) ends at
    # base + 5 x 33 + 33 + 32. The range still starts at each table's base.
    full = decode(encode_tmatmul(base_tmatmul(m=64, n=64, k=1, in0_pitch_g=33, in1_pitch_g=33),
                                 seg0_rotary=1, init_a=101, init_b=33, aux_a=5100, aux_b=8132))
    assert full.status == OK
    assert full.read_ranges[-2:] == [(5100, 5330), (8132, 8362)]
    assert full.reads == sum(1 << r for r in (0, 9, 10, 15, 16))
    assert full.writes == (1 << 1) | (1 << 2)

    # Reduced build: rows 13 to 32 in groups 1 to 4, last tile (4, 1) at
    # base + 4 x 10 + 9, and regions of 64 words
    small = encode_tmatmul(base_tmatmul(m=20, n=12, k=1, in0_pitch_k=9, in0_pitch_g=9,
                                        in1_base=100, in1_pitch_k=9, in1_pitch_g=9,
                                        out_pitch_k=9, out_pitch_g=18),
                           seg0_rotary=1, init_a=13, init_b=10, aux_a=315, aux_b=700)
    reduced = decode(small, 8)
    assert reduced.status == OK
    assert reduced.read_ranges[-2:] == [(315, 372), (700, 757)]
    assert reduced.reads == sum(1 << r for r in (0, 1, 4, 5, 10, 11))
    assert reduced.writes == (1 << 15) | (1 << 16)
