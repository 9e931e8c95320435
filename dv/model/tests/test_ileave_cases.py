# ============================================================================
# test_ileave_cases.py  Committed interleaved read cases match their writer
# ============================================================================

import subprocess
import sys
from pathlib import Path

WRITER = Path(__file__).resolve().parents[1] / "gen_ileave_cases.py"
COMMITTED = Path(__file__).resolve().parents[2] / "tests" / "cases"
NAMES = ["ileave_err_decerr", "ileave_err_slverr", "ileave_rows"]


def read_lines(path):
    lines = {}
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            continue
        fields = line.split()
        lines[int(fields[0], 16)] = int(fields[1], 16).to_bytes(32, "little")
    return lines


def test_ileave_cases_are_their_writers_output(tmp_path):
    subprocess.run([sys.executable, str(WRITER), "--out", str(tmp_path)], check=True,
                   capture_output=True)
    assert sorted(p.name for p in tmp_path.iterdir()) == NAMES
    for name in NAMES:
        for file in ("case.cfg", "mem.hex", "expect.hex"):
            assert (tmp_path / name / file).read_text() == \
                (COMMITTED / name / file).read_text(), f"{name}/{file}"


# Every store of these cases writes back the rows of one load, so the
# expected image must hold the source bytes at the store's rows. This reads
# the DMA fields directly rather than through the model.
def test_ileave_stores_copy_their_loads():
    from cprmodel.commands import decode, dma_sys_addr

    for name in NAMES:
        case = COMMITTED / name
        initial = read_lines(case / "mem.hex")
        expected = read_lines(case / "expect.hex")
        rings = [line.split() for line in (case / "case.cfg").read_text().splitlines()
                 if line.startswith("ring ")]

        def byte(lines, addr):
            return lines.get(addr - addr % 32, bytes(32))[addr % 32]

        commands = []
        for ring in rings:
            base, tail = int(ring[2], 16), int(ring[4])
            for slot in range(tail):
                data = bytes(byte(initial, base + 64 * slot + b) for b in range(64))
                commands.append(decode(data, 32))
        loads = {}
        checked = 0
        for cmd in commands:
            if cmd.opcode != 0x02:
                continue
            v = cmd.fields
            key = (v["gbuf_addr"], v["row_bytes"], v["count1"], v["count2"])
            if not v["store"]:
                loads[key] = v
                continue
            source = loads[key]
            for j2 in range(v["count2"]):
                for j1 in range(v["count1"]):
                    src = dma_sys_addr(source) + j2 * source["sys_stride2"] + \
                        j1 * source["sys_stride1"]
                    dst = dma_sys_addr(v) + j2 * v["sys_stride2"] + j1 * v["sys_stride1"]
                    for b in range(v["row_bytes"]):
                        assert byte(expected, dst + b) == byte(initial, src + b), \
                            f"{name}: byte {b} of row ({j2}, {j1}) at {dst + b:#x}"
                        checked += 1
        assert checked > 0, name
