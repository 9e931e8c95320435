# ============================================================================
# test_ferr_cases.py  Committed fetch-error ring cases match their writer
# ============================================================================

import subprocess
import sys
from pathlib import Path

WRITER = Path(__file__).resolve().parents[1] / "gen_ferr_cases.py"
COMMITTED = Path(__file__).resolve().parents[2] / "tests" / "cases"
TWICE = ["ferr_twice_ahead", "ferr_reduced_twice_ahead"]
REENABLE = ["ferr_reenable_abort", "ferr_reduced_reenable_abort"]


def test_ferr_cases_are_their_writers_output(tmp_path):
    subprocess.run([sys.executable, str(WRITER), "--out", str(tmp_path)], check=True,
                   capture_output=True)
    assert sorted(p.name for p in tmp_path.iterdir()) == sorted(TWICE + REENABLE)
    for name in TWICE + REENABLE:
        for file in ("case.cfg", "mem.hex", "expect.hex"):
            assert (tmp_path / name / file).read_text() == \
                (COMMITTED / name / file).read_text(), f"{name}/{file}"


# ----------------------------------------------------------------------------
# Read from the case files without the model
# ----------------------------------------------------------------------------

def read_lines(path):
    """Memory lines, each byte with whether the file checks it."""
    lines = {}
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            continue
        fields = line.split()
        mask = int(fields[2], 16) if len(fields) == 3 else 0xFFFFFFFF
        data = int(fields[1], 16).to_bytes(32, "little")
        lines[int(fields[0], 16)] = [(data[b], bool(mask >> b & 1)) for b in range(32)]
    return lines


def byte(lines, addr):
    """Value of a byte and whether it is checked; an absent line is zero and unchecked."""
    return lines.get(addr - addr % 32, [(0, False)] * 32)[addr % 32]


class Files:
    def __init__(self, name):
        case = COMMITTED / name
        self.name = name
        self.initial = read_lines(case / "mem.hex")
        self.expected = read_lines(case / "expect.hex")
        self.cfg = [line.split() for line in (case / "case.cfg").read_text().splitlines()
                    if not line.startswith("#")]
        self.block = int(self.first("block")[1])
        ring = next(f for f in self.cfg if f[:2] == ["ring", "0"])
        self.base, self.log2_size = int(ring[2], 16), int(ring[3])
        self.tail, self.jobs = int(ring[4]), int(ring[5])
        self.beats = {(f[1], int(f[2], 16), int(f[3], 16)): int(f[4]) for f in self.cfg
                      if f[0] == "port_beats"}
        self.once = {(f[1], int(f[2], 16), int(f[3], 16)) for f in self.cfg if f[0] == "port_once"}

    def first(self, key):
        return next(f for f in self.cfg if f[0] == key)

    def slot(self, pointer):
        return self.base + 64 * (pointer % (1 << self.log2_size))

    def command(self, pointer):
        from cprmodel.commands import decode

        data = bytes(byte(self.initial, self.slot(pointer) + b)[0] for b in range(64))
        return decode(data, self.block)

    def job(self, start):
        """Length of the job at start and its DMA commands as (store,
        system address, bytes)."""
        from cprmodel.commands import dma_sys_addr

        length = self.command(start).fields["length"]
        dmas = []
        for c in range(1, length):
            v = self.command(start + c).fields
            assert self.command(start + c).opcode == 0x02 and v["count1"] == v["count2"] == 1
            dmas.append((v["store"], dma_sys_addr(v), v["row_bytes"]))
        return length, dmas

    def holds(self, dst, src, size):
        """The destination is checked and holds the source."""
        return all(byte(self.expected, dst + b) == (byte(self.initial, src + b)[0], True)
                   for b in range(size))

    def keeps(self, dst, size):
        return all(byte(self.expected, dst + b) == (byte(self.initial, dst + b)[0], True)
                   for b in range(size))

    def unchecked(self, dst, size):
        return not any(byte(self.expected, dst + b)[1] for b in range(size))

    def fault(self):
        f = self.first("beat_fault")
        return int(f[1], 16), int(f[2], 16), f[3], int(f[4])

    def entries(self):
        return [(int(f[1]), int(f[2]), int(f[3]), int(f[4]), int(f[5]), f[6], int(f[7], 16))
                for f in self.cfg if f[0] == "err_entry"]


# F of ring 0 is a JOB and three pairs of a load and a store of its rows. Its
# command 3 fails on its first beat twice, both errors are logged at slot 3,
# and F then runs once: each store holds its load's rows and each transfer
# is seen once.
def test_ferr_twice_runs_the_job_once():
    for name in TWICE:
        case = Files(name)
        length, dmas = case.job(0)
        assert length == case.tail == 7 and case.jobs == 1
        assert [store for store, _, _ in dmas] == [0, 1] * 3
        assert case.fault() == (case.slot(3), case.slot(3) + case.block - 1, "slverr", 2)
        assert not case.command(3).fields["store"]
        assert case.entries() == [(i, 2, 0, 3, 3, "slverr", case.slot(3)) for i in range(2)]
        assert int(case.first("errors")[1]) == 2
        for (_, src, size), (_, dst, _) in zip(dmas[0::2], dmas[1::2]):
            assert case.holds(dst, src, size), f"{name}: {dst:#x}"
            assert case.beats[("read", src, src + size - 1)] == size // case.block
            assert case.beats[("write", dst, dst + size - 1)] == size // case.block


# J lies at slots 32 to 53 and K behind it. The first beat of slot 42 fails
# once. The pairs of J ahead of slot 42 may have run before the abort, so
# their destinations are not compared and each beat may be moved once. Those
# from slot 42 on never run, and K runs once.
def test_ferr_reenable_runs_k_alone():
    for name in REENABLE:
        case = Files(name)
        start = int(next(f for f in case.cfg if f[:2] == ["ring_start", "0"])[2])
        j_length, j_dmas = case.job(start)
        k_length, k_dmas = case.job(start + j_length)
        assert (start, j_length, k_length, case.tail, case.jobs) == (32, 22, 3, 57, 1)
        failed = start + 10
        assert case.fault() == (case.slot(failed), case.slot(failed) + case.block - 1, "slverr", 1)
        assert case.entries() == [(0, 2, 0, failed, failed, "slverr", case.slot(failed))]
        assert int(case.first("errors")[1]) == 1

        (_, slow, slow_size), pairs = j_dmas[0], j_dmas[1:]
        assert ("read", slow, slow + slow_size - 1) in case.once
        assert ("read", case.slot(start), case.slot(start + j_length - 1) + 63) in case.once
        for index in range(0, len(pairs), 2):
            (_, src, size), (_, dst, _) = pairs[index], pairs[index + 1]
            if start + 2 + index < failed:
                assert case.unchecked(dst, size), f"{name}: {dst:#x}"
                assert ("read", src, src + size - 1) in case.once
                assert ("write", dst, dst + size - 1) in case.once
            else:
                assert case.keeps(dst, size), f"{name}: {dst:#x}"
                assert case.beats[("read", src, src + size - 1)] == 0
                assert case.beats[("write", dst, dst + size - 1)] == 0
        (_, src, size), (_, dst, _) = k_dmas
        assert case.holds(dst, src, size)
        assert case.beats[("read", src, src + size - 1)] == size // case.block
        assert case.beats[("write", dst, dst + size - 1)] == size // case.block
