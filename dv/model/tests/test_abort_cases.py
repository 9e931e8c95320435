# ============================================================================
# test_abort_cases.py  Committed abort and counter cases match their writer
# ============================================================================

import subprocess
import sys
from pathlib import Path

WRITER = Path(__file__).resolve().parents[1] / "gen_abort_cases.py"
COMMITTED = Path(__file__).resolve().parents[2] / "tests" / "cases"


def test_abort_cases_are_their_writers_output(tmp_path):
    subprocess.run([sys.executable, str(WRITER), "--out", str(tmp_path)], check=True,
                   capture_output=True)
    names = sorted(p.name for p in tmp_path.iterdir())
    assert len(names) == 18
    for name in names:
        for file in ("case.cfg", "mem.hex", "expect.hex"):
            assert (tmp_path / name / file).read_text() == \
                (COMMITTED / name / file).read_text(), f"{name}/{file}"
