# ============================================================================
# test_npu.py  DMA, rings, abort and the generated cases
# ============================================================================

import subprocess
import sys
from pathlib import Path

import pytest

from cprmodel.commands import (OP_TMATMUL, decode, encode, encode_dma, encode_fence,
                               encode_job, set_bits, tmatmul_fields)
from cprmodel.npu import ModelError, Npu
from cprmodel.tmatmul import read_mx_tensor
from test_tmatmul import check_output, reference_out

GEN = Path(__file__).resolve().parents[1] / "gen_cases.py"


def post(npu, ring, base, commands, log2_size=4):
    for slot, cmd in enumerate(commands):
        for b, byte in enumerate(cmd):
            npu.mem[base + 64 * slot + b] = byte
    npu.set_ring(ring, base, log2_size, len(commands))


# ----------------------------------------------------------------------------
# DMA
# ----------------------------------------------------------------------------

def test_load_pads_last_word():
    npu = Npu(32)
    data = bytes(range(1, 41))
    for i, byte in enumerate(data):
        npu.mem[0x1005 + i] = byte
    npu.dma(decode(encode_dma(0, 0x1005, 7, 40)).fields)
    assert npu.gbuf[7] == int.from_bytes(data[:32], "little")
    assert npu.gbuf[8] == int.from_bytes(data[32:], "little")
    assert 9 not in npu.gbuf


def test_store_exact_bytes():
    npu = Npu(32)
    npu.gbuf[3] = int.from_bytes(bytes(range(100, 132)), "little")
    npu.gbuf[4] = int.from_bytes(bytes(range(200, 232)), "little")
    for addr in range(0x2000, 0x2040):
        npu.mem[addr] = 0xEE
    npu.dma(decode(encode_dma(1, 0x2003, 3, 34)).fields)
    assert npu.mem[0x2002] == 0xEE
    assert [npu.mem[0x2003 + b] for b in range(34)] == list(range(100, 132)) + [200, 201]
    assert npu.mem[0x2003 + 34] == 0xEE
    assert npu.written == set(range(0x2003, 0x2003 + 34))


def test_strides_and_wrap():
    npu = Npu(8)
    top = (1 << 40) - 4
    for b in range(8):
        npu.mem[(top + b) % (1 << 40)] = b + 1
        npu.mem[0x500 + b] = 0x10 + b
    npu.dma(decode(encode_dma(0, top, 100, 8), 8).fields)
    assert npu.gbuf[100] == int.from_bytes(bytes([1, 2, 3, 4, 5, 6, 7, 8]), "little")
    v = decode(encode_dma(0, 0x500, 10, 3, count1=2, count2=2, sys_stride1=2,
                          sys_stride2=4, gbuf_stride1=1, gbuf_stride2=5), 8).fields
    npu.dma(v)
    assert npu.gbuf[10] == 0x121110
    assert npu.gbuf[11] == 0x141312
    assert npu.gbuf[15] == 0x161514
    assert npu.gbuf[16] == 0x001716


def test_store_of_unwritten_word_is_an_error():
    npu = Npu(32)
    with pytest.raises(ModelError):
        npu.dma(decode(encode_dma(1, 0, 0, 32)).fields)


# ----------------------------------------------------------------------------
# Rings, jobs and abort
# ----------------------------------------------------------------------------

def store_job(sys_src, sys_dst, length=32):
    return [encode_job(4), encode_dma(0, sys_src, 0, length), encode_fence(),
            encode_dma(1, sys_dst, 0, length)]


def test_jobs_and_abort():
    npu = Npu(32)
    for b in range(32):
        npu.mem[0x8000 + b] = b + 1
    bad = store_job(0x8000, 0x9000)
    bad[2] = set_bits(bad[2], 3, 0, 32, 1)
    good = store_job(0x8000, 0xA000)
    post(npu, 0, 0x1000, bad + good)
    npu.run()
    assert [(e.cause, e.ring, e.index) for e in npu.errors] == [(3, 0, 2)]
    assert all(0x9000 + b not in npu.mem for b in range(32))
    assert [npu.mem[0xA000 + b] for b in range(32)] == list(range(1, 33))
    # The aborted job is not counted
    assert npu.rings[0].fetch == 8 and npu.rings[0].jobs == 1


def test_reserved_kind_and_inner_job():
    npu = Npu(32)
    job = [encode_job(3), encode_fence(), encode(0x05, kind=3, rows=1, blocks=1)]
    post(npu, 0, 0x1000, job + [encode_job(2), encode_job(1)])
    npu.run()
    assert [e.cause for e in npu.errors] == [3, 3]
    assert npu.rings[0].fetch == 5


def test_framing_error_disables_ring():
    npu = Npu(32)
    post(npu, 1, 0x2000, [encode_fence(), encode_job(1)])
    npu.run()
    assert [(e.cause, e.ring, e.index) for e in npu.errors] == [(5, 1, 0)]
    assert not npu.rings[1].enabled and npu.rings[1].fetch == 0


def test_job_waits_for_its_last_command():
    npu = Npu(32)
    post(npu, 0, 0x1000, [encode_job(3), encode_fence(), encode_fence()])
    npu.rings[0].tail = 2
    npu.run()
    assert npu.rings[0].jobs == 0
    npu.rings[0].tail = 3
    npu.run()
    assert npu.rings[0].jobs == 1


def test_ring_wraps_modulo_size():
    npu = Npu(32)
    post(npu, 0, 0x1000, [encode_fence(), encode_job(1), encode_job(1), encode_job(2)],
         log2_size=2)
    npu.rings[0].fetch = 0xFFFF
    npu.rings[0].tail = 0x0003
    npu.run()
    assert npu.errors == [] and npu.rings[0].jobs == 3


# ----------------------------------------------------------------------------
# Generated cases
# ----------------------------------------------------------------------------

class CheckedNpu(Npu):
    """Checks every TMATMUL against the fractions reference while it runs."""

    def execute(self, decoded):
        if decoded.opcode != OP_TMATMUL:
            return super().execute(decoded)
        cmd = tmatmul_fields(decoded.fields)
        a, ea = read_mx_tensor(self.gbuf, cmd.in0_base, cmd.in0_pitch_k, cmd.in0_pitch_g,
                               cmd.in0_fmt, cmd.m, cmd.k, self.block)
        b, eb = read_mx_tensor(self.gbuf, cmd.in1_base, cmd.in1_pitch_k, cmd.in1_pitch_g,
                               cmd.in1_fmt, cmd.n, cmd.k, self.block)
        expected = reference_out(a, ea, b, eb)
        self.gbuf.written.clear()
        super().execute(decoded)
        written = set(self.gbuf.written)
        self.matmuls = getattr(self, "matmuls", 0) + 1
        check_output(self.gbuf, written, cmd, expected, self.block)


def read_hex(path, fields, header="# generated by dv/model/gen_cases.py, do not edit"):
    lines = path.read_text().splitlines()
    assert lines[0] == header
    rows = {}
    for line in lines[1:]:
        parts = line.split()
        assert len(parts) == fields and len(parts[0]) == 10 and len(parts[1]) == 64
        addr = int(parts[0], 16)
        assert addr % 32 == 0 and addr not in rows
        rows[addr] = [int(p, 16) for p in parts[1:]]
    return rows


@pytest.fixture(scope="module")
def cases(tmp_path_factory):
    out = tmp_path_factory.mktemp("cases")
    subprocess.run([sys.executable, str(GEN), "--out", str(out)], check=True,
                   capture_output=True)
    return out


def case_names(cases):
    return sorted(p.name for p in cases.iterdir())


def test_case_list(cases):
    assert len(case_names(cases)) == 21


@pytest.mark.parametrize("name", [
    "mm_i8i8_in1stat", "mm_i8i8_in0stat", "mm_i8i4_in1stat", "mm_i8i4_in0stat",
    "mm_fi32_out", "mm_partial", "mm_m1", "mm_k1", "mm_k32", "mm_unaligned", "mm_corner",
    "rand_s1", "rand_s2", "rand_s3", "rand_s4", "err_malformed", "err_axi_then_clean",
    "store_order", "reduced_mm", "reduced_mm_in0stat"])
def test_case_replays(cases, name):
    folder = cases / name
    cfg = folder.joinpath("case.cfg").read_text().splitlines()
    assert cfg[0].startswith("# generated by dv/model/gen_cases.py")
    settings = [line.split() for line in cfg[1:]]
    block = int(next(s[1] for s in settings if s[0] == "block"))
    errors = int(next(s[1] for s in settings if s[0] == "errors"))

    npu = CheckedNpu(block)
    npu.read_faults = [(int(s[1], 16), int(s[2], 16)) for s in settings
                       if s[0] == "inject_range"]
    for addr, (data,) in read_hex(folder / "mem.hex", 2).items():
        for b in range(32):
            npu.mem[addr + b] = (data >> (8 * b)) & 0xFF
    initial = dict(npu.mem)
    rings = [s for s in settings if s[0] == "ring"]
    assert rings
    for _, index, base, log2_size, tail, jobs in rings:
        npu.set_ring(int(index), int(base, 16), int(log2_size), int(tail))
    npu.run()
    assert len(npu.errors) == errors
    assert getattr(npu, "matmuls", 0) >= 1 or name == "store_order"
    for _, index, _, _, _, jobs in rings:
        assert npu.rings[int(index)].jobs == int(jobs)

    # Every written byte is checked, and the stores wrote what their fields say
    expect = read_hex(folder / "expect.hex", 3)
    for addr in npu.written:
        assert expect[addr - addr % 32][1] >> (addr % 32) & 1
    for addr, (data, mask) in expect.items():
        for b in range(32):
            if mask >> b & 1:
                assert npu.mem.get(addr + b, 0) == (data >> (8 * b)) & 0xFF
    changed = {a for a in npu.written if npu.mem[a] != initial.get(a, 0)}
    assert len(changed) > 0.9 * len(npu.written)


def test_sync_has_no_data_effect_and_host_abort_stops_at_its_command():
    npu = Npu(32)
    npu.mem.update({0x8000 + b: b + 1 for b in range(32)})
    job = [encode_job(5), encode_dma(0, 0x8000, 0, 32), encode(0x07, wait=0, sync_id=3, peer=1),
           encode(0x07, wait=1, sync_id=4), encode_dma(1, 0x9000, 0, 32)]
    post(npu, 0, 0x1000, job + job)
    npu.host_aborts = {(0, 3)}
    npu.run()
    assert [(e.cause, e.ring, e.index) for e in npu.errors] == [(6, 0, 3)]
    assert [npu.mem[0x9000 + b] for b in range(32)] == list(range(1, 33))
    assert npu.rings[0].jobs == 1 and npu.rings[0].fetch == 10


def test_sync_cases_are_their_writers_output(tmp_path):
    writer = GEN.parent / "gen_sync_cases.py"
    committed = GEN.parents[1] / "tests" / "cases"
    subprocess.run([sys.executable, str(writer), "--out", str(tmp_path)], check=True,
                   capture_output=True)
    names = sorted(p.name for p in tmp_path.iterdir())
    assert names == ["sync_abort", "sync_apb", "sync_overflow", "sync_pair", "sync_peer_reset",
                     "sync_peer_reset_mid", "sync_ring_rule"]
    for name in names:
        for file in ("case.cfg", "mem.hex", "expect.hex"):
            assert (tmp_path / name / file).read_text() == \
                (committed / name / file).read_text(), f"{name}/{file}"
