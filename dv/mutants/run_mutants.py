#!/usr/bin/env python3
# ============================================================================
# run_mutants.py  Apply table mutants to copies and run their tests
# ============================================================================
"""Run the mutant table.

The source tree is copied once into BUILD/src. Each selected row gets its own
copy in BUILD/<id>/, the row's line is replaced there, and the row's make
target runs in that copy. The working tree is never written. Before the
mutants, every target in use runs once on an unmodified copy, and a target
that fails there fails the run, because a kill means nothing against a test
that already fails.

Outcomes:
  killed     the test failed (a check, an assertion or the cycle watchdog)
  survived   the test passed
  no-build   the copy did not build, which is no kill
  timeout    the wall-clock limit ran out, which is no kill
  line-gone  the old text is no longer at that line, nor once elsewhere
             in the file

The run passes when every ci row is killed. Waived rows are not run by
default, and at most two rows may be waived.
"""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw_mutants import read_table  # noqa: E402

TREE = ["Makefile", "rtl", "dv", "include", "syn", "tools", "model"]
MAKEFILES = ["-f", "Makefile", "-f", os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                                  "mutants.mk")]
WAIVER_LIMIT = 2


# ============================================================================
# Copies
# ============================================================================
def copy_tree(source, destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    ignore = shutil.ignore_patterns("build", "__pycache__", "*.pyc")
    for name in TREE:
        path = os.path.join(source, name)
        if os.path.isdir(path):
            shutil.copytree(path, os.path.join(destination, name), ignore=ignore, symlinks=True)
        elif os.path.isfile(path):
            shutil.copy2(path, destination)


def export_revision(repository, revision, destination):
    """The tree of a git revision, as an archive unpacked in destination."""
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    listed = subprocess.run(["git", "-C", repository, "ls-tree", "--name-only", revision],
                            capture_output=True, text=True, check=True).stdout.split()
    entries = [name for name in TREE if name in listed]
    archive = subprocess.run(["git", "-C", repository, "archive", revision] + entries,
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", destination], input=archive, check=True)


def apply(row, tree):
    """Replace the row's line in the copy; False when the old text is gone."""
    path = os.path.join(tree, row["file"])
    if not os.path.isfile(path):
        return False
    with open(path, encoding="utf-8", newline="") as handle:
        lines = handle.read().split("\n")
    index = row["line"] - 1
    if index >= len(lines) or lines[index] != row["old"]:
        # Edits above the line move it without removing it. A moved line is
        # used only when its text occurs exactly once in the file.
        matches = [n for n, text in enumerate(lines) if text == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    lines[index] = row["new"]
    with open(path, "w", encoding="utf-8", newline="") as handle:
        handle.write("\n".join(lines))
    return True


# ============================================================================
# Test runs
# ============================================================================
def run_target(tree, target, log_path, timeout, jobs):
    """(outcome, seconds) of one make target in one copy."""
    command = ["make", "--no-print-directory", "-C", tree] + MAKEFILES + \
              ["BUILD=build", f"NPROC={jobs}", target]
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return "timeout", time.monotonic() - start
    seconds = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    if status == 0:
        return "passed", seconds
    # make names the target whose recipe failed; a failed prerequisite is a
    # build, and the core script reports its own build failures
    failed = re.findall(r"^make(?:\[\d+\])?: \*\*\* \[[^\]]*?: ([^\]]+)\] Error", text, re.M)
    if any(name != target for name in failed) or re.search(r"^FAIL\s+build\b", text, re.M):
        return "no-build", seconds
    return "failed", seconds


def run_mutant(row, jobs, args, source_tree):
    tree = os.path.join(args.build, row["id"])
    copy_tree(source_tree, tree)
    log_path = os.path.join(args.build, "logs", row["id"] + ".log")
    if not apply(row, tree):
        outcome, seconds = "line-gone", 0.0
    else:
        result, seconds = run_target(tree, row["test"], log_path, args.timeout, jobs)
        outcome = {"failed": "killed", "passed": "survived"}.get(result, result)
    if not args.keep:
        shutil.rmtree(tree, ignore_errors=True)
    return row, outcome, seconds


def run_baseline(target, jobs, args, source_tree):
    name = "base-" + target
    tree = os.path.join(args.build, name)
    copy_tree(source_tree, tree)
    log_path = os.path.join(args.build, "logs", name + ".log")
    result, seconds = run_target(tree, target, log_path, args.timeout, jobs)
    if not args.keep:
        shutil.rmtree(tree, ignore_errors=True)
    return target, result, seconds


# ============================================================================
# Scheduling
# ============================================================================
# A run starts only when it fits: at most --jobs copies, the NPROC of the
# copies within --cores, their peak memory within --memory and the copies of a
# target within its --limit. No worker then waits on a run that cannot start.
# The longest runs go first, and a run too large for the budget starts alone.
DEFAULT_COST = (40.0, 1.0)


def available_gigabytes():
    with open("/proc/meminfo", encoding="ascii") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 2**20
    return 0.0


def run_scheduled(runs, args):
    """Yield (target, function, result) as runs finish; a run is (target, function, item)."""
    def cost(target):
        for pattern, value in args.costs:
            if fnmatch.fnmatchcase(target, pattern):
                seconds, gigabytes, nproc = value
                return seconds, gigabytes, nproc or args.make_jobs
        return DEFAULT_COST + (args.make_jobs,)

    pending = sorted(runs, key=lambda run: -cost(run[0])[0])
    running = {}
    memory = 0.0
    cores = 0
    copies = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while pending or running:
            for run in list(pending):
                target, function, item = run
                _, gigabytes, nproc = cost(target)
                if len(running) >= args.jobs:
                    break
                if running and (memory + gigabytes > args.memory or cores + nproc > args.cores):
                    continue
                if copies.get(target, 0) >= args.limits.get(target, args.jobs):
                    continue
                pending.remove(run)
                memory += gigabytes
                cores += nproc
                copies[target] = copies.get(target, 0) + 1
                running[pool.submit(function, item, nproc, args, args.source_tree)] = run
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                target, function, _ = running.pop(future)
                _, gigabytes, nproc = cost(target)
                memory -= gigabytes
                cores -= nproc
                copies[target] -= 1
                yield target, function, future.result()


# ============================================================================
# Main
# ============================================================================
def print_rst(rows, results_paths):
    """The table as an RST simple table, with outcomes from results files."""
    outcomes = {}
    for results_path in results_paths:
        with open(results_path, encoding="utf-8") as handle:
            for line in handle.read().split("\n")[1:]:
                if line:
                    fields = line.split("\t")
                    outcomes[fields[0]] = (fields[3], fields[2])
    header = ["Id", "Unit", "Line", "Class", "Operator", "Target", "Status", "Outcome"]
    table = [header]
    for row in rows:
        outcome, target = outcomes.get(row["id"], ("not run", row["test"]))
        table.append([row["id"], row["unit"], f"``{os.path.basename(row['file'])}:{row['line']}``",
                      row["class"], row["operator"], f"``{target}``", row["status"], outcome])
    widths = [max(len(line[column]) for line in table) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)

    def text(line):
        return "  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip()

    print("\n".join([rule, text(header), rule] + [text(line) for line in table[1:]] + [rule]))


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    repo = os.path.dirname(os.path.dirname(here))
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", default=os.path.join(here, "mutants.tsv"))
    parser.add_argument("--source", default=repo, help="tree to copy")
    parser.add_argument("--rev", default="",
                        help="copy this git revision of --source instead of its files")
    parser.add_argument("--build", default=os.path.join(repo, "build", "mutants"))
    parser.add_argument("--status", default="ci",
                        help="comma-separated statuses to run")
    parser.add_argument("--ids", default="", help="comma-separated ids, overriding --status")
    parser.add_argument("--test", default="", help="run every selected row with this target")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--nproc", type=int, default=0,
                        help="NPROC of each copy's make, default the cores shared out by --jobs")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per run")
    parser.add_argument("--limit", metavar="TARGET=N", action="append", default=[],
                        help="run at most N copies of TARGET at a time")
    parser.add_argument("--cost", metavar="TARGET=SECONDS:GB[:NPROC]", action="append",
                        default=[],
                        help="expected time and peak memory of one copy of a target (a "
                             "shell pattern, first match counts), and its NPROC if not that "
                             f"of every copy; default {DEFAULT_COST[0]:.0f}:{DEFAULT_COST[1]}")
    parser.add_argument("--memory", type=float, default=0.0,
                        help="GB the copies may take together, default 90 %% of the "
                             "memory available at the start")
    parser.add_argument("--cores", type=int, default=os.cpu_count() or 2,
                        help="sum of the NPROC of the copies running at once")
    parser.add_argument("--no-baseline", action="store_true")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--rst", metavar="RESULTS", nargs="+",
                        help="print the table with the outcomes of results.tsv files and stop")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    args.make_jobs = args.nproc or max(1, (os.cpu_count() or 2) // args.jobs)
    args.limits = {}
    for item in args.limit:
        target, _, count = item.partition("=")
        if not target or not count.isdigit() or int(count) < 1:
            sys.exit(f"FAIL mutants: bad --limit {item}")
        args.limits[target] = int(count)
    args.costs = []
    for item in args.cost:
        target, _, value = item.partition("=")
        match = re.fullmatch(r"(\d+(?:\.\d+)?):(\d+(?:\.\d+)?)(?::(\d+))?", value)
        if not target or not match:
            sys.exit(f"FAIL mutants: bad --cost {item}")
        args.costs.append((target, (float(match.group(1)), float(match.group(2)),
                                    int(match.group(3) or 0))))
    args.memory = args.memory or 0.9 * available_gigabytes()

    rows = read_table(args.table)
    if args.rst:
        print_rst(rows, args.rst)
        return 0
    waived = [row["id"] for row in rows if row["status"] == "waived"]
    if args.ids:
        wanted = set(args.ids.split(","))
        selected = [row for row in rows if row["id"] in wanted]
        missing = wanted - {row["id"] for row in selected}
        if missing:
            sys.exit(f"FAIL mutants: no row {', '.join(sorted(missing))}")
    else:
        statuses = set(args.status.split(","))
        selected = [row for row in rows if row["status"] in statuses]
    if args.test:
        selected = [dict(row, test=args.test) for row in selected]
    if not selected:
        print("FAIL mutants: no row selected")
        return 1

    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)
    args.source_tree = os.path.join(args.build, "src")
    if args.rev:
        export_revision(os.path.abspath(args.source), args.rev, args.source_tree)
    else:
        copy_tree(os.path.abspath(args.source), args.source_tree)
    start = time.monotonic()
    failures = []

    # Baselines run beside the mutants and are judged at the end
    runs = []
    if not args.no_baseline:
        runs += [(target, run_baseline, target) for target in sorted({row["test"] for row in selected})]
    runs += [(row["test"], run_mutant, row) for row in selected]
    print(f"mutants: {len(runs)} runs, at most {args.jobs} copies, {args.cores} cores and "
          f"{args.memory:.1f} GB at once", flush=True)
    results = []
    for _, function, result in run_scheduled(runs, args):
        if function is run_baseline:
            target, outcome, seconds = result
            print(f"base  {'':8s} {target:28s} {outcome:9s} {seconds:6.0f} s", flush=True)
            if outcome != "passed":
                failures.append(f"baseline {target} {outcome}")
            continue
        row, outcome, seconds = result
        results.append(result)
        print(f"{row['id']:5s} {row['status']:8s} {row['test']:28s} {outcome:9s} "
              f"{seconds:6.0f} s  {row['file']}:{row['line']}", flush=True)

    results.sort(key=lambda item: item[0]["id"])
    with open(os.path.join(args.build, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("id\tstatus\ttest\toutcome\tseconds\n")
        for row, outcome, seconds in results:
            handle.write(f"{row['id']}\t{row['status']}\t{row['test']}\t{outcome}\t{seconds:.0f}\n")

    for row, outcome, _ in results:
        if row["status"] in ("waived", "equivalent") and outcome in ("killed", "survived"):
            continue
        if row["status"] != "ci" and not args.ids:
            continue
        if outcome != "killed":
            failures.append(f"{row['id']} {outcome}")
    if len(waived) > WAIVER_LIMIT:
        failures.append(f"{len(waived)} rows waived, at most {WAIVER_LIMIT} allowed")

    killed = sum(1 for _, outcome, _ in results if outcome == "killed")
    elapsed = time.monotonic() - start
    summary = f"{killed} of {len(results)} killed, {len(waived)} waived, in {elapsed:.0f} s"
    if failures:
        print(f"FAIL mutants: {summary}; {', '.join(failures)}")
        return 1
    print(f"PASS mutants: {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
