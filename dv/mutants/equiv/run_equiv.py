#!/usr/bin/env python3
# ============================================================================
# run_equiv.py  Equivalence proofs of mutant table rows
# ============================================================================
"""Prove mutant rows equivalent to the design.

Each row id has a proof description in this folder: <id>.eqy for an
equivalence check of the unmodified source (gold) against the mutated copy
(gate), or <id>.sby for a property proof. The mutated copy is made in
BUILD/<id>/gate with the row applied as run_mutants.py applies it. A proof
passes only when the tool reports PASS; a failed, undecided or aborted proof
fails the run.

With --control, the proof description of each selected row is run instead on
copies with the control rows applied, one at a time, each a ci row of the
same unit. Such a run passes only when the tool reports FAIL, which shows that
the harness can tell a changed design apart; a pass, an undecided or an
aborted proof fails it.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
from draw_mutants import read_table  # noqa: E402
from run_mutants import apply  # noqa: E402

REPO = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))


# Unit testbench file list that names the RTL of a row's unit
UNIT_LISTS = {"cmd": "dv/unit/cmd/cmd.f", "dma": "dv/unit/dma/dma.f", "ppa": "dv/unit/acc/acc.f"}


def file_list(root, unit):
    """The RTL files of the unit testbench's file list, under root."""
    with open(os.path.join(REPO, UNIT_LISTS[unit]), encoding="utf-8") as handle:
        names = [line.strip() for line in handle if line.strip().startswith("rtl/")]
    return " ".join(os.path.join(root, name) for name in names)


def prove(row, args, change=None):
    """Outcome and seconds of the row's proof, with change applied to the gate."""
    change = change or row
    name = row["id"] if change is row else f"{row['id']}-control-{change['id']}"
    work = os.path.join(args.build, name)
    if os.path.exists(work):
        shutil.rmtree(work)
    gate = os.path.join(work, "gate")
    os.makedirs(gate)
    shutil.copytree(os.path.join(args.source, "rtl"), os.path.join(gate, "rtl"))
    if not apply(change, gate):
        return "line-gone", 0.0

    kinds = [ext for ext in ("eqy", "sby") if os.path.isfile(os.path.join(HERE, f"{row['id']}.{ext}"))]
    if len(kinds) != 1:
        return "no-proof", 0.0
    kind = kinds[0]
    with open(os.path.join(HERE, f"{row['id']}.{kind}"), encoding="utf-8") as handle:
        text = handle.read()
    text = (text.replace("@GOLD_FILES@", file_list(args.source, row["unit"]))
                .replace("@GATE_FILES@", file_list(gate, row["unit"]))
                .replace("@EQUIV@", HERE))
    text = "\n".join(line for line in text.split("\n") if not line.startswith("#"))
    config = os.path.join(work, f"{row['id']}.{kind}")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write(text)

    if kind == "eqy":
        command = ["eqy", "-j", str(args.jobs), "-f", config, "-d", os.path.join(work, "run")]
    else:
        command = ["sby", "-f", config, "-d", os.path.join(work, "run")]
    log_path = os.path.join(work, "proof.log")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=work,
                                    timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout", time.monotonic() - start
    seconds = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        done = re.findall(r"DONE \((\w+), rc=(\d+)\)", log.read())
    if status == 0 and done and done[-1] == ("PASS", "0"):
        return "proven", seconds
    return (done[-1][0].lower() if done else "error"), seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", default=os.path.join(os.path.dirname(HERE), "mutants.tsv"))
    parser.add_argument("--source", default=REPO, help="tree holding the unmodified rtl")
    parser.add_argument("--build", default=os.path.join(REPO, "build", "mutants", "equiv"))
    parser.add_argument("--ids", default="", help="comma-separated ids, default every row "
                        "whose status is equivalent")
    parser.add_argument("--control", default="", help="comma-separated killed rows to run the "
                        "proofs on instead, each of which must fail")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="parallel partitions")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per proof")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    args.source = os.path.abspath(args.source)
    os.makedirs(args.build, exist_ok=True)

    rows = read_table(args.table)
    if args.ids:
        wanted = args.ids.split(",")
        selected = [row for row in rows if row["id"] in wanted]
        missing = set(wanted) - {row["id"] for row in selected}
        if missing:
            print(f"FAIL equiv: no row {', '.join(sorted(missing))}")
            return 1
    else:
        selected = [row for row in rows if row["status"] == "equivalent"]
    if not selected:
        print("FAIL equiv: no row selected")
        return 1

    # Negative controls
    controls = []
    for name in filter(None, args.control.split(",")):
        control = next((row for row in rows if row["id"] == name), None)
        if control is None or control["status"] != "ci":
            print(f"FAIL equiv: control {name} is not a ci row")
            return 1
        strangers = [row["id"] for row in selected if row["unit"] != control["unit"]]
        if strangers:
            print(f"FAIL equiv: control {name} is not of the unit of {', '.join(strangers)}")
            return 1
        controls.append(control)
    runs = [(row, control) for row in selected for control in controls] or \
           [(row, None) for row in selected]
    expected = "fail" if controls else "proven"

    failures = []
    results = []
    for row, control in runs:
        outcome, seconds = prove(row, args, control)
        label = f"{row['id']} on {control['id']}" if control else row["id"]
        test = f"mutants-equiv control {control['id']}" if control else "mutants-equiv"
        results.append((row, test, outcome, seconds))
        print(f"{label:11s} {outcome:9s} {seconds:6.0f} s  {row['file']}:{row['line']}",
              flush=True)
        if outcome != expected:
            failures.append(f"{label} {outcome}")
    results_name = "control.tsv" if controls else "results.tsv"
    with open(os.path.join(args.build, results_name), "w", encoding="utf-8") as handle:
        handle.write("id\tstatus\ttest\toutcome\tseconds\n")
        for row, test, outcome, seconds in results:
            handle.write(f"{row['id']}\t{row['status']}\t{test}\t{outcome}\t{seconds:.0f}\n")
    if failures:
        print(f"FAIL equiv: {', '.join(failures)}")
        return 1
    if controls:
        print(f"PASS equiv: {len(runs)} proofs fail on their controls")
    else:
        print(f"PASS equiv: {len(selected)} rows proven equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
