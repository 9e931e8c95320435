#!/usr/bin/env python3
# ============================================================================
# equivalence_tree.py  Module-by-module equivalence of one unit
# ============================================================================
import argparse
import concurrent.futures
import hashlib
import os
import re
import subprocess
import sys
import time

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BOX_NOTE = re.compile(r"^//\s*(\S+):\s*(\w+)\s*#\((.*)\)\s*$")
BOX_PARAM = re.compile(r"\.(\w+)\(([^()]*)\)")
SIZED_HEX = re.compile(r"^\d+'[sS]?[hH]([0-9a-fA-F_]+)$")


def read_table(path, unit):
    """Rows of one unit: module, parameters of the unit top, children."""
    top = None
    top_parameters = []
    children = {}
    with open(path) as table:
        for number, line in enumerate(table, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 4:
                sys.exit(f"{path}:{number}: expected UNIT MODULE PARAMETERS CHILDREN")
            if words[0] != unit:
                continue
            module, parameters, kids = words[1], words[2], words[3:]
            if top is None:
                top = module
                top_parameters = [] if parameters == "-" else parameters.split(",")
            elif parameters != "-":
                sys.exit(f"{path}:{number}: only the unit top takes parameters")
            children[module] = [] if kids == ["-"] else kids
    if top is None:
        sys.exit(f"{path}: no row for unit {unit}")
    return top, top_parameters, children


def plain_value(value):
    """32'h0000002b as 43, other values as written."""
    match = SIZED_HEX.match(value.strip())
    if match:
        return str(int(match.group(1).replace("_", ""), 16))
    return value.strip()


def child_boxes(box_file, kids):
    """Each child box of a proof with the parameters it was built with."""
    found = {}
    with open(box_file) as boxes:
        text = boxes.read()
    for line in text.splitlines():
        match = BOX_NOTE.match(line)
        if match and match.group(2) in kids:
            parameters = tuple(f"{name}={plain_value(value)}"
                               for name, value in BOX_PARAM.findall(match.group(3)))
            found[match.group(1)] = (match.group(2), parameters)
    for kid in kids:
        if re.search(rf"^module {re.escape(kid)}\(", text, re.M):
            found.setdefault(kid, (kid, ()))
    return list(found.values())


def work_name(module, parameters):
    if not parameters:
        return module
    digest = hashlib.sha1(" ".join(parameters).encode()).hexdigest()[:10]
    return f"{module}__{digest}"


def summary_value(path, key):
    try:
        with open(path) as summary:
            for line in summary:
                if line.startswith(key):
                    return line[len(key):].strip()
    except OSError:
        pass
    return "-"


def prove(out_dir, file_list, module, parameters, kids, log):
    work = os.path.join(out_dir, work_name(module, parameters))
    netlist_dir = os.path.join(work, "in")
    start = time.time()
    with open(log, "w") as log_file:
        synth = subprocess.run(
            ["gatesyn", "tools/synth_unit.tcl", netlist_dir, file_list, module,
             *parameters, *kids],
            cwd=REPO, stdout=log_file, stderr=subprocess.STDOUT)
        if synth.returncode != 0:
            return work, "no netlist", time.time() - start
        env = dict(os.environ, EQ_BOXES=" ".join(kids))
        proof = subprocess.run(
            ["tools/equivalence.sh", work, module, file_list, netlist_dir, *parameters],
            cwd=REPO, env=env, stdout=log_file, stderr=subprocess.STDOUT)
    status = proof.returncode
    verdict = {0: "equal", 1: "different", 2: "undecided"}.get(status, f"exit {status}")
    return work, verdict, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    top, top_parameters, children = read_table(args.table, args.unit)
    os.makedirs(args.out, exist_ok=True)

    # A child is proved once its parent is done, since the parent's box file
    # gives its parameters. Children start as soon as their parent ends, not
    # when the parent's whole level ends.
    done = set()
    rows = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        running = {}

        def submit(module, parameters):
            key = (module, parameters)
            if key in done:
                return
            done.add(key)
            kids = children.get(module, [])
            log = os.path.join(args.out, work_name(module, parameters) + ".log")
            running[pool.submit(prove, args.out, args.file_list, module,
                                list(parameters), kids, log)] = (module, parameters, kids)

        submit(top, tuple(top_parameters))
        while running:
            finished, _ = concurrent.futures.wait(
                running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                module, parameters, kids = running.pop(future)
                work, verdict, seconds = future.result()
                cells = summary_value(os.path.join(work, "in", "summary.rpt"), "cells")
                claim = summary_value(os.path.join(work, "job.yaml"), "mode:")
                rows.append((module, ",".join(parameters) or "-", len(kids), cells, claim,
                             verdict, seconds))
                print(f"{verdict:10s} {module} {','.join(parameters)}", flush=True)
                box_file = os.path.join(work, "in", "ref.v.boxes")
                if kids and os.path.exists(box_file):
                    for kid, kid_parameters in child_boxes(box_file, kids):
                        submit(kid, kid_parameters)
                elif kids:
                    rows.append((module, "-", len(kids), "-", "-", "no box file", 0))

    listed = set(children) | {kid for kids in children.values() for kid in kids}
    proved_modules = {module for module, _ in done}
    for module in sorted(listed - proved_modules):
        rows.append((module, "-", 0, "-", "-", "not reached", 0))

    report = os.path.join(args.out, "summary.rpt")
    with open(report, "w") as summary:
        summary.write(f"{'module':24s} {'boxes':>5s} {'cells':>8s} {'claim':8s} {'result':12s} "
                      f"{'time s':>7s}  parameters\n")
        for module, parameters, boxes, cells, claim, verdict, seconds in rows:
            summary.write(f"{module:24s} {boxes:5d} {cells:>8s} {claim:8s} {verdict:12s} "
                          f"{seconds:7.0f}  {parameters}\n")
        failed = [row for row in rows if row[5] != "equal"]
        summary.write(f"\n{'FAIL' if failed else 'PASS'} equivalence {args.unit}: "
                      f"{len(rows) - len(failed)} of {len(rows)} modules equal\n")
    with open(report) as summary:
        print(summary.read(), end="")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
