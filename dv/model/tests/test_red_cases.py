# ============================================================================
# test_red_cases.py  Committed REDUCE and function cases match their writer
# ============================================================================

import subprocess
import sys
from pathlib import Path

WRITER = Path(__file__).resolve().parents[1] / "gen_red_cases.py"
COMMITTED = Path(__file__).resolve().parents[2] / "tests" / "cases"


def test_red_cases_are_their_writers_output(tmp_path):
    # The writer also checks softmax and RMSNorm against float64 and stops
    # when either is beyond its stated tolerance
    result = subprocess.run([sys.executable, str(WRITER), "--out", str(tmp_path)], check=True,
                            capture_output=True, text=True)
    assert "tolerance" in result.stdout
    names = sorted(p.name for p in tmp_path.iterdir())
    assert len(names) == 20
    for name in names:
        for file in ("case.cfg", "mem.hex", "expect.hex"):
            assert (tmp_path / name / file).read_text() == \
                (COMMITTED / name / file).read_text(), f"{name}/{file}"
