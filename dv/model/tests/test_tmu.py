# ============================================================================
# test_tmu.py  Tensor unit moves, checks and the generated TMU cases
# ============================================================================

import random
import subprocess
import sys
from fractions import Fraction
from pathlib import Path

import pytest

from cprmodel.commands import MALFORMED, OK, OP_FENCE, OP_JOB, decode, encode_tmu
from cprmodel.npu import ModelError
from cprmodel.tmatmul import mx_tile, unpack_mx_tile
from cprmodel.tmu import tmu
from reference import encode, value

GEN = Path(__file__).resolve().parents[1] / "gen_tmu_cases.py"
COMMITTED = Path(__file__).resolve().parents[2] / "tests" / "cases"


def run(image, block, **fields):
    decoded = decode(encode_tmu(**fields), block)
    assert decoded.status == OK, decoded.reason
    tmu(image, decoded.fields, block)


def place(image, base, rows, exps, block):
    for offset, word in enumerate(mx_tile(0, rows, exps, block)):
        image[base + offset] = word


def read(image, base, nrows, block):
    words = [image[base + w] for w in range(1 + nrows)]
    return unpack_mx_tile(0, words, nrows, block)


class Image(dict):
    def __missing__(self, addr):
        raise ModelError(f"word {addr} not written")


def append_one(old_row, old_exp, position, new_value, new_exp, block=8):
    """V append of one channel: returns (row, exponent) of the merged block."""
    image = Image()
    place(image, 0, [old_row], [old_exp], block)
    source = [0] * block
    source[0] = new_value
    place(image, 100, [source], [new_exp], block)
    run(image, block, kind=2, src_base=100, rows=1, dst_base=0, dst_row=position,
        count1=1, count2=1)
    rows, exps = read(image, 0, 1, block)
    return rows[0], exps[0]


# ----------------------------------------------------------------------------
# V append, worked by hand
# ----------------------------------------------------------------------------

def test_append_raises_block_exponent():
    # 100, -50 and 3 at 2^0 convert to FI32 exponents -16, -17 and -21. The
    # new 127 at 2^2 has FI32 exponent -14, so the block exponent becomes
    # -14 + 16 = 2 and the old elements are divided by 4 with ties to even:
    # 25, -12.5 -> -12 and 0.75 -> 1.
    row, exp = append_one([100, -50, 3, 0, 0, 0, 0, 0], 0, 3, 127, 2)
    assert (row, exp) == ([25, -12, 1, 127, 0, 0, 0, 0], 2)


def test_append_into_empty_block():
    # 3 at 2^5 is 3 x 2^21 at FI32 exponent -16, block exponent 0, element 96
    row, exp = append_one([0] * 8, -128, 5, 3, 5)
    assert (row, exp) == ([0, 0, 0, 0, 0, 96, 0, 0], 0)


def test_append_of_zero_into_empty_block():
    row, exp = append_one([0] * 8, -128, 2, 0, 40)
    assert (row, exp) == ([0] * 8, -128)


def test_append_keeps_a_full_scale_block():
    # 70 at 2^-3 has FI32 exponent -19, so the block exponent stays -3
    row, exp = append_one([10, 20, 30, 40, 50, 60, 70, 0], -3, 7, -7, -3)
    assert (row, exp) == ([10, 20, 30, 40, 50, 60, 70, -7], -3)


def test_append_renormalizes_small_elements():
    # A lone -1 is -2^23 at FI32 exponent -23, so the block exponent is -7
    # and the element -128. A lone 1 is 2^22 at -22: exponent -6, element 64.
    assert append_one([0] * 8, -128, 0, -1, 0) == ([-128] + [0] * 7, -7)
    assert append_one([0] * 8, -128, 0, 1, 0) == ([64] + [0] * 7, -6)
    # -64 is -2^23 at -17: exponent -1, element -128
    assert append_one([0] * 8, -128, 4, -64, 0) == ([0] * 4 + [-128] + [0] * 3, -1)


def test_minus_128_at_exponent_127():
    # -128 x 2^127 is -2^23 at FI32 exponent 111, block exponent 127
    row, exp = append_one([127, -1, 64, 0, 0, 0, 0, 0], 127, 3, -128, 127)
    assert (row, exp) == ([127, -1, 64, -128, 0, 0, 0, 0], 127)
    # Not masked: -128 stays a value. 1 x 2^120 rounds to 0 at 2^127.
    row, exp = append_one([1, 0, 0, 0, 0, 0, 0, 0], 120, 7, -128, 127)
    assert (row, exp) == ([0, 0, 0, 0, 0, 0, 0, -128], 127)


def test_append_at_the_lowest_exponent():
    # 127 x 2^-113 needs FI32 exponent -129, so it is kept as 127 x 2^15 at
    # -128. The block exponent is -112 and 127 / 2 = 63.5 rounds to 64.
    row, exp = append_one([127, 0, 0, 0, 0, 0, 0, 0], -113, 1, 0, 0)
    assert (row, exp) == ([64, 0, 0, 0, 0, 0, 0, 0], -112)


def test_append_at_last_position_then_new_tile():
    block = 8
    image = Image()
    old = [[c + 1] * 7 + [0] for c in range(block)]
    old[0] = [10, 20, 30, 40, 50, 60, 70, 0]
    place(image, 0, old, [-3] * block, block)
    # Next tile along the tokens: zero fill first
    run(image, block, kind=1, rows=block, dst_base=9, count1=1, count2=1)
    first = [-7, 0, 0, 0, 0, 0, 0, 0]
    second = [5, 0, 0, 0, 0, 0, 0, 0]
    place(image, 100, [first, second], [-3, -3], block)
    run(image, block, kind=2, src_base=100, src_row=0, rows=block, dst_base=0, dst_row=7,
        count1=1, count2=1)
    run(image, block, kind=2, src_base=100, src_row=1, rows=block, dst_base=9, dst_row=0,
        count1=1, count2=1)

    rows, exps = read(image, 0, block, block)
    assert rows[0] == [10, 20, 30, 40, 50, 60, 70, -7] and exps[0] == -3
    # Channel 1: 2 x 2^-3 with 0 appended. 2 is 2^22 at -24, exponent -8,
    # element 2 x 32 = 64.
    assert rows[1] == [64] * 7 + [0] and exps[1] == -8
    rows, exps = read(image, 9, block, block)
    # 5 x 2^-3 is 5 x 2^20 at -23: exponent -7, element 80
    assert rows[0] == [80] + [0] * 7 and exps[0] == -7
    assert rows[1:] == [[0] * 8] * 7 and exps[1:] == [-128] * 7


def test_append_leaves_rows_beyond_rows():
    block = 8
    image = Image()
    place(image, 0, [[1] * 8] * 8, [0] * 8, block)
    place(image, 50, [[9] * 8], [-2], block)
    before = dict(image)
    run(image, block, kind=2, src_base=50, rows=3, dst_base=0, dst_row=6, count1=1, count2=1)
    for r in range(4, 9):
        assert image[r] == before[r]
    assert (image[0] >> 24) == (before[0] >> 24)
    assert all(image[r] != before[r] for r in range(1, 4))


# ----------------------------------------------------------------------------
# V append against an independent fractions reference
# ----------------------------------------------------------------------------

def reference_append(old_row, old_exp, new_value, new_exp, position):
    exact = [Fraction(m) * Fraction(2) ** old_exp for m in old_row]
    exact[position] = Fraction(new_value) * Fraction(2) ** new_exp
    words = [encode(x) for x in exact]
    exps = [((w >> 24) & 0xFF) - (256 if w >> 31 else 0) for w in words if w]
    if not exps:
        return [0] * len(old_row), -128
    block_exp = min(max(exps) + 16, 127)
    row = [max(-128, min(127, round(value(w) / Fraction(2) ** block_exp))) for w in words]
    return row, block_exp


@pytest.mark.parametrize("block", [8, 32])
def test_append_random_against_reference(block):
    rng = random.Random(block)
    for trial in range(400):
        style = rng.random()
        if style < 0.1:
            old = [0] * block
        elif style < 0.3:
            old = [rng.randint(-3, 3) for _ in range(block)]
        else:
            old = [rng.randint(-128, 127) for _ in range(block)]
        old_exp = rng.choice([rng.randint(-128, 127), rng.randint(-10, 10), -128, 127, -113])
        new_exp = rng.choice([rng.randint(-128, 127), old_exp + rng.randint(-9, 9)])
        new_exp = max(-128, min(127, new_exp))
        new_value = rng.choice([rng.randint(-128, 127), -128, 127, 0, 1, -1])
        position = rng.randrange(block)
        got = append_one(old, old_exp, position, new_value, new_exp, block)
        assert got == reference_append(old, old_exp, new_value, new_exp, position), trial


# ----------------------------------------------------------------------------
# Copy and zero fill
# ----------------------------------------------------------------------------

def test_copy_rows_and_exponent_bytes():
    block = 8
    image = Image()
    src_rows = [[16 * r + i for i in range(8)] for r in range(8)]
    place(image, 0, src_rows, [-4, -3, -2, -1, 1, 2, 3, 4], block)
    dst_rows = [[-r - 1] * 8 for r in range(8)]
    place(image, 20, dst_rows, [10, 11, 12, 13, 14, 15, 16, 17], block)
    run(image, block, kind=0, src_base=0, src_row=2, rows=3, dst_base=20, dst_row=4,
        count1=1, count2=1)
    rows, exps = read(image, 20, 8, block)
    assert exps == [10, 11, 12, 13, -2, -1, 1, 17]
    assert rows == dst_rows[:4] + src_rows[2:5] + dst_rows[7:]


def test_full_copy_needs_no_destination():
    image = Image()
    place(image, 0, [[r] * 8 for r in range(8)], list(range(8)), 8)
    run(image, 8, kind=0, src_base=0, rows=8, dst_base=30, count1=1, count2=1)
    assert [image[30 + w] for w in range(9)] == [image[w] for w in range(9)]
    with pytest.raises(ModelError):
        run(image, 8, kind=0, src_base=0, rows=7, dst_base=60, count1=1, count2=1)


def test_zero_fill_partial():
    image = Image()
    place(image, 0, [[7] * 8] * 8, [3] * 8, 8)
    run(image, 8, kind=1, rows=2, dst_base=0, dst_row=5, count1=1, count2=1)
    rows, exps = read(image, 0, 8, 8)
    assert exps == [3] * 5 + [-128, -128, 3]
    assert rows == [[7] * 8] * 5 + [[0] * 8] * 2 + [[7] * 8]


def test_move_order_and_strides():
    # Head split: count1 over the two blocks of a head, count2 over heads
    block = 8
    image = Image()
    for k in range(6):
        place(image, 10 * k, [[k * 10 + r] * 8 for r in range(3)], [k, k + 1, k + 2], block)
    for head in range(3):
        for k in range(2):
            place(image, 200 + 50 * head + 4 * k, [[-1] * 8] * 3, [9] * 3, block)
    run(image, block, kind=0, src_base=0, rows=3, dst_base=200, count1=2, count2=3,
        src_stride1=10, src_stride2=20, dst_stride1=4, dst_stride2=50)
    for head in range(3):
        for k in range(2):
            rows, exps = read(image, 200 + 50 * head + 4 * k, 3, block)
            source = 2 * head + k
            assert rows == [[source * 10 + r] * 8 for r in range(3)]
            assert exps == [source, source + 1, source + 2]


# ----------------------------------------------------------------------------
# Decoder checks and ranges
# ----------------------------------------------------------------------------

def status(block=32, **fields):
    values = dict(count1=1, count2=1, rows=4, dst_base=1000)
    values.update(fields)
    return decode(encode_tmu(**values), block).status


def test_malformed_rules():
    assert status() == OK
    assert status(kind=3) == MALFORMED
    assert status(rows=0) == MALFORMED
    assert status(rows=32) == OK and status(rows=33) == MALFORMED
    assert status(count1=0) == MALFORMED and status(count2=0) == MALFORMED
    assert status(src_row=28) == OK and status(src_row=29) == MALFORMED
    assert status(dst_row=28) == OK and status(dst_row=29) == MALFORMED
    assert status(kind=2, rows=32, src_row=31, dst_row=31) == OK
    assert status(kind=1, dst_row=28) == OK
    for name in ("src_base", "src_row", "src_stride1", "src_stride2"):
        assert status(kind=1, **{name: 1}) == MALFORMED, name
    assert status(kind=1, dst_row=29) == MALFORMED
    assert status(block=8, rows=8) == OK and status(block=8, rows=9) == MALFORMED
    assert status(block=8, kind=2, rows=8, src_row=7, dst_row=7) == OK
    assert status(block=8, kind=2, rows=8, src_row=8) == MALFORMED
    assert status(block=8, kind=2, rows=8, dst_row=8) == MALFORMED


def test_gbuf_end():
    assert status(kind=1, rows=3, dst_base=16380) == OK
    assert status(kind=1, rows=4, dst_base=16380) == MALFORMED
    assert status(rows=1, src_base=16382, src_row=0) == OK
    assert status(rows=1, src_base=16382, src_row=1) == MALFORMED
    assert status(rows=1, src_base=100, count1=3, src_stride1=8141, dst_base=0,
                  dst_stride1=1) == OK
    assert status(rows=1, src_base=100, count1=3, src_stride1=8142, dst_base=0,
                  dst_stride1=1) == MALFORMED
    assert status(block=8, kind=1, rows=8, dst_base=2039) == OK
    assert status(block=8, kind=1, rows=8, dst_base=2040) == MALFORMED


def test_overlap_and_ranges():
    # Copy rows 2..4 of the tile at 100: words 100 to 105
    copy = decode(encode_tmu(kind=0, src_base=100, src_row=2, rows=3, dst_base=106,
                             count1=1, count2=1))
    assert copy.status == OK
    assert copy.read_ranges == [(100, 105)] and copy.write_ranges == [(106, 109)]
    assert status(src_base=100, src_row=2, rows=3, dst_base=105) == MALFORMED
    assert status(src_base=100, rows=3, dst_base=97) == MALFORMED
    assert status(src_base=100, rows=3, dst_base=96) == OK
    # Moves widen the ranges
    assert status(src_base=0, rows=1, count1=4, src_stride1=33, dst_base=100) == MALFORMED
    assert status(src_base=0, rows=1, count1=4, src_stride1=33, dst_base=101) == OK
    # One region may hold both
    assert status(src_base=0, rows=1, dst_base=2) == OK
    append = decode(encode_tmu(kind=2, src_base=500, src_row=3, rows=5, dst_base=300,
                               dst_row=9, count1=2, count2=1, src_stride1=2,
                               dst_stride1=33))
    assert append.status == OK
    assert append.read_ranges == [(500, 506), (300, 338)]
    assert append.write_ranges == [(300, 338)]
    fill = decode(encode_tmu(kind=1, rows=2, dst_base=40, dst_row=30, count1=1, count2=1))
    assert fill.read_ranges == [] and fill.write_ranges == [(40, 72)]


# ----------------------------------------------------------------------------
# Generated cases
# ----------------------------------------------------------------------------

@pytest.fixture(scope="module")
def cases(tmp_path_factory):
    out = tmp_path_factory.mktemp("tmu_cases")
    subprocess.run([sys.executable, str(GEN), "--out", str(out)], check=True,
                   capture_output=True)
    return out


def test_generated_cases_replay(cases):
    from test_npu import read_hex
    from cprmodel.npu import Npu
    names = sorted(p.name for p in cases.iterdir())
    assert any(n.startswith("tmu_") for n in names) and any(n.startswith("sb_") for n in names)
    for name in names:
        folder = cases / name
        for file in ("case.cfg", "mem.hex", "expect.hex"):
            assert (COMMITTED / name / file).read_text() == (folder / file).read_text(), name
        header = "# generated by dv/model/gen_tmu_cases.py, do not edit"
        settings = [line.split() for line in
                    folder.joinpath("case.cfg").read_text().splitlines()[1:]]
        block = int(next(s[1] for s in settings if s[0] == "block"))
        npu = Npu(block)
        npu.read_faults = [(int(s[1], 16), int(s[2], 16)) for s in settings
                           if s[0] == "inject_range"]
        for addr, (data,) in read_hex(folder / "mem.hex", 2, header).items():
            for b in range(32):
                npu.mem[addr + b] = (data >> (8 * b)) & 0xFF
        for _, index, base, log2_size, tail, jobs in [s for s in settings if s[0] == "ring"]:
            npu.set_ring(int(index), int(base, 16), int(log2_size), int(tail))
        if name.startswith("sb_"):
            # The last job relies on the scoreboard alone
            ring = npu.rings[0]
            slots = [npu.read_bytes(ring.slot_addr(p), 64)[0] for p in range(ring.tail)]
            last_job = max(p for p, opcode in enumerate(slots) if opcode == OP_JOB)
            assert OP_FENCE not in slots[last_job:] and len(slots) - last_job >= 8, name
        npu.run()
        errors = int(next(s[1] for s in settings if s[0] == "errors"))
        assert len(npu.errors) == errors, name
        if errors:
            cause = int(next(s[1] for s in settings if s[0] == "error_cause"))
            assert {e.cause for e in npu.errors} == {cause}, name
        expect = read_hex(folder / "expect.hex", 3, header)
        for addr in npu.written:
            assert expect[addr - addr % 32][1] >> (addr % 32) & 1, name
        for addr, (data, mask) in expect.items():
            for b in range(32):
                if mask >> b & 1:
                    assert npu.mem.get(addr + b, 0) == (data >> (8 * b)) & 0xFF, name


# ----------------------------------------------------------------------------
# Every byte code through a copy, worked from the rules
# ----------------------------------------------------------------------------

def case_bytes(path, fields, header):
    from test_npu import read_hex
    image = {}
    for addr, (data, *_) in read_hex(path, fields, header).items():
        for b in range(32):
            image[addr + b] = (data >> (8 * b)) & 0xFF
    return image


@pytest.mark.parametrize("name", ["tmu_copy_all_codes", "tmu_reduced_copy_all_codes"])
def test_copy_carries_every_code(name):
    from cprmodel.commands import dma_sys_addr
    header = "# generated by dv/model/gen_tmu_cases.py, do not edit"
    folder = COMMITTED / name
    settings = [line.split() for line in
                folder.joinpath("case.cfg").read_text().splitlines()[1:]]
    block = int(next(s[1] for s in settings if s[0] == "block"))
    _, _, ring_base, _, tail, _ = next(s for s in settings if s[0] == "ring")
    mem = case_bytes(folder / "mem.hex", 2, header)
    expect = case_bytes(folder / "expect.hex", 3, header)

    commands = []
    for slot in range(int(tail)):
        addr = int(ring_base, 16) + 64 * slot
        commands.append(decode(bytes(mem.get(addr + i, 0) for i in range(64)), block))
    dmas = [c.fields for c in commands if c.name == "DMA"]
    (copy,) = [c.fields for c in commands if c.name == "TMU"]
    assert copy["kind"] == 0 and copy["count2"] == 1

    # Loads
    gbuf = {}
    for dma in (d for d in dmas if not d["store"]):
        assert dma["count1"] == dma["count2"] == 1 and dma["row_bytes"] % block == 0
        data = bytes(mem[dma_sys_addr(dma) + i] for i in range(dma["row_bytes"]))
        for w in range(len(data) // block):
            gbuf[dma["gbuf_addr"] + w] = data[w * block:(w + 1) * block]
    source = dict(gbuf)

    # Copy: row words whole, exponent bytes of the moved rows only
    codes, moved_exps, kept_differ = [], [], False
    rows, src_row, dst_row = copy["rows"], copy["src_row"], copy["dst_row"]
    for c1 in range(copy["count1"]):
        src = copy["src_base"] + c1 * copy["src_stride1"]
        dst = copy["dst_base"] + c1 * copy["dst_stride1"]
        exps = bytearray(source[dst])
        for r in range(rows):
            gbuf[dst + 1 + dst_row + r] = source[src + 1 + src_row + r]
            exps[dst_row + r] = source[src][src_row + r]
            codes += source[src + 1 + src_row + r]
            moved_exps.append(source[src][src_row + r])
        kept = [b for b in range(block) if not dst_row <= b < dst_row + rows]
        kept_differ |= any(source[dst][b] != source[src][b] for b in kept)
        gbuf[dst] = bytes(exps)
    assert sorted(codes) == list(range(256))
    assert {0x7F, 0x80} <= set(moved_exps) and kept_differ

    # Stores: every destination word, each byte as the copy left it
    stored = set()
    for dma in (d for d in dmas if d["store"]):
        sys_addr = dma_sys_addr(dma)
        for w in range(dma["row_bytes"] // block):
            word = bytes(expect[sys_addr + w * block + i] for i in range(block))
            assert word == gbuf[dma["gbuf_addr"] + w], (name, dma["gbuf_addr"] + w)
            stored.add(dma["gbuf_addr"] + w)
    dst_words = {copy["dst_base"] + c1 * copy["dst_stride1"] + w
                 for c1 in range(copy["count1"]) for w in range(1 + block)}
    assert dst_words <= stored
