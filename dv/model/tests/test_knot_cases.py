# ============================================================================
# test_knot_cases.py  Extreme knot case: writer output, cells reached, range
# ============================================================================

import subprocess
import sys
from pathlib import Path

import numpy as np

import cprmodel.lut as lut
from cprmodel.lut import SHAPES, U_BITS
from cprmodel.npu import Npu

WRITER = Path(__file__).resolve().parents[1] / "gen_knot_cases.py"
COMMITTED = Path(__file__).resolve().parents[2] / "tests" / "cases"
KNOT_MIN, KNOT_MAX = -128, 127


def test_knot_cases_are_their_writers_output(tmp_path):
    subprocess.run([sys.executable, str(WRITER), "--out", str(tmp_path)], check=True,
                   capture_output=True, text=True)
    names = sorted(p.name for p in tmp_path.iterdir())
    assert names == ["fn_knot_extremes"]
    for name in names:
        for file in ("case.cfg", "mem.hex", "expect.hex"):
            assert (tmp_path / name / file).read_text() == \
                (COMMITTED / name / file).read_text(), f"{name}/{file}"


# ----------------------------------------------------------------------------
# The committed case reaches the extreme cells it is written for
# ----------------------------------------------------------------------------

def load_case(case_dir):
    lines = (case_dir / "case.cfg").read_text().splitlines()
    block = next(int(line.split()[1]) for line in lines if line.startswith("block"))
    npu = Npu(block)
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


def test_knot_case_reaches_extreme_cells(monkeypatch):
    seen = {func: set() for func in SHAPES}
    interpolate = lut.interpolate

    def recording(func, table, u):
        shape = SHAPES[func]
        t_bits = U_BITS - shape.index_bits
        w_bits = t_bits - shape.sub_bits
        t = u & ((1 << t_bits) - 1)
        cell, w = t >> w_bits, t & ((1 << w_bits) - 1)
        row = ((u >> t_bits) >> (shape.index_bits - shape.group_bits)) << shape.sub_bits
        left = table.residual[row + cell] if cell else 0
        right = table.residual[row + cell + 1] if cell + 1 < (1 << shape.sub_bits) else 0
        seen[func].add((left, right, w, w_bits))
        return interpolate(func, table, u)

    monkeypatch.setattr(lut, "interpolate", recording)
    load_case(COMMITTED / "fn_knot_extremes").run()

    for func, shape in SHAPES.items():
        w_bits = U_BITS - shape.index_bits - shape.sub_bits
        top = (1 << w_bits) - 1
        cells = {(left, right, w) for left, right, w, _ in seen[func]}
        sums = [left * ((1 << w_bits) - w) + right * w for left, right, w in cells]
        assert min(sums) == KNOT_MIN << w_bits, lut.NAMES[func]
        assert max(sums) == KNOT_MAX << w_bits, lut.NAMES[func]
        pairs = [(KNOT_MIN, 0), (0, KNOT_MIN), (KNOT_MAX, 0), (0, KNOT_MAX)]
        if shape.sub_bits > 1:
            pairs += [(KNOT_MIN, KNOT_MAX), (KNOT_MAX, KNOT_MIN), (KNOT_MIN, KNOT_MIN),
                      (KNOT_MAX, KNOT_MAX)]
        for left, right in pairs:
            for w in (0, 1, 2, top - 1, top):
                assert (left, right, w) in cells, (lut.NAMES[func], left, right, w)


# ----------------------------------------------------------------------------
# Range of the weighted knot sum, every knot pair at every weight
# ----------------------------------------------------------------------------

def test_weighted_knot_sum_stays_within_one_knot_times_the_cell():
    for w_bits in sorted({U_BITS - s.index_bits - s.sub_bits for s in SHAPES.values()}):
        w = np.arange(1 << w_bits, dtype=np.int32)[None, :]
        right = np.arange(KNOT_MIN, KNOT_MAX + 1, dtype=np.int32)[:, None]
        low = high = 0
        for left in range(KNOT_MIN, KNOT_MAX + 1):
            total = left * ((1 << w_bits) - w) + right * w
            assert np.array_equal(total, (left << w_bits) + (right - left) * w)
            low, high = min(low, int(total.min())), max(high, int(total.max()))
        assert (low, high) == (KNOT_MIN << w_bits, KNOT_MAX << w_bits), w_bits
