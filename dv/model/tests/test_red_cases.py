# ============================================================================
# test_red_cases.py  REDUCE and function cases: writer output, REDUCE replay
# ============================================================================

import subprocess
import sys
from fractions import Fraction
from pathlib import Path

import pytest

from cprmodel.commands import OP_REDUCE
from cprmodel.npu import Npu
from reference import MASK, encode, value

WRITER = Path(__file__).resolve().parents[1] / "gen_red_cases.py"
COMMITTED = Path(__file__).resolve().parents[2] / "tests" / "cases"


def test_red_cases_are_their_writers_output(tmp_path):
    # The writer also checks softmax and RMSNorm against float64 and stops
    # when either is beyond its stated tolerance
    result = subprocess.run([sys.executable, str(WRITER), "--out", str(tmp_path)], check=True,
                            capture_output=True, text=True)
    assert "tolerance" in result.stdout
    names = sorted(p.name for p in tmp_path.iterdir())
    assert len(names) == 25
    for name in names:
        for file in ("case.cfg", "mem.hex", "expect.hex"):
            assert (tmp_path / name / file).read_text() == \
                (COMMITTED / name / file).read_text(), f"{name}/{file}"


# ----------------------------------------------------------------------------
# Every REDUCE of the committed cases against an independent reading
# ----------------------------------------------------------------------------

def signed(word, bits):
    word &= (1 << bits) - 1
    return word - (1 << bits) if word >> (bits - 1) else word


def independent_reduce(gbuf, v, block):
    """Row results of 5.8 from the tile layouts, with fractions."""
    lanes = block // 4
    results = []
    for r in range(v["rows"]):
        group, row = divmod(r, block)
        live, running = [], Fraction(0)
        for k in range(v["blocks"]):
            tile = v["in_base"] + group * v["in_pitch_g"] + k * v["in_pitch_k"]
            if v["in_fi32"]:
                words = [(gbuf[tile + 4 * row + i // lanes] >> (32 * (i % lanes))) & 0xFFFFFFFF
                         for i in range(block)]
                live += [value(w) for w in words if w != MASK]
                continue
            exp = signed(gbuf[tile] >> (8 * row), 8)
            elems = [signed(gbuf[tile + 1 + row] >> (8 * i), 8) for i in range(block)]
            kept = [m for m in elems if not (v["in_masked"] and m == -128)]
            live += [Fraction(m) * Fraction(2) ** exp for m in kept]
            if v["kind"] == 1:
                running = value(encode(running + sum(kept) * Fraction(2) ** exp))
            elif v["kind"] == 2:
                running = value(encode(running + sum(m * m for m in kept)
                                       * Fraction(2) ** (2 * exp)))
        if v["kind"] == 0:
            results.append(encode(max(live)) if live else MASK)
        else:
            results.append(encode(running))
    return results


class CheckedNpu(Npu):
    def __init__(self, block):
        super().__init__(block)
        self.reduces = 0

    def execute(self, decoded):
        want = None
        if decoded.opcode == OP_REDUCE:
            want = independent_reduce(self.gbuf, decoded.fields, self.block)
        super().execute(decoded)
        if want is None:
            return
        lanes = self.block // 4
        base = decoded.fields["out_base"]
        padded = want + [0] * (-len(want) % lanes)
        for w in range(len(padded) // lanes):
            assert self.gbuf[base + w] == sum(padded[w * lanes + lane] << (32 * lane)
                                              for lane in range(lanes)), (base, w)
        self.reduces += 1


def load_case(case_dir):
    lines = (case_dir / "case.cfg").read_text().splitlines()
    block = next(int(line.split()[1]) for line in lines if line.startswith("block"))
    npu = CheckedNpu(block)
    for line in (case_dir / "mem.hex").read_text().splitlines():
        if line.startswith("#"):
            continue
        addr, data = (int(field, 16) for field in line.split())
        for b in range(32):
            npu.mem[addr + b] = (data >> (8 * b)) & 0xFF
    for line in lines:
        if line.startswith("ring "):
            _, ring, base, log2_size, tail, _ = line.split()
            npu.set_ring(int(ring), int(base, 16), int(log2_size), int(tail))
    return npu


@pytest.mark.parametrize("name", ["reduce_max_fi32", "reduce_max_mx8", "reduce_sum",
                                  "reduce_sumsq", "reduce_masked", "reduce_groups",
                                  "reduce_malformed", "reduce_rand_s1", "reduce_rand_s2",
                                  "reduced_reduce", "softmax_causal", "rmsnorm_512"])
def test_reduce_against_independent_reading(name):
    npu = load_case(COMMITTED / name)
    npu.run()
    assert npu.reduces > 0
