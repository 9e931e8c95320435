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
MACROS = {"fakeram7_256x256", "fakeregfile_32x46"}
MODULE = re.compile(r"^module (\S+?)\((.*?)^endmodule", re.M | re.S)
PORT = re.compile(r"^\s*(input|output|inout)\s+(\[[^]]*\])?\s*([^\s;]+)\s*;", re.M)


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
    """Each child box of a proof: its name, module and parameters."""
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
    return [(box, module, parameters) for box, (module, parameters) in found.items()]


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


def sha256(path):
    with open(path, "rb") as source:
        return hashlib.sha256(source.read()).hexdigest()


def module_netlist(out_dir, work, module):
    return os.path.join(out_dir, work, "in", module + ".v")


def named_netlist(path, module, box):
    """The netlist text of one module, renamed to the box that its parent holds."""
    with open(path) as netlist:
        text = netlist.read()
    header = re.compile(rf"^module {re.escape(module)}\(", re.M)
    if len(re.findall(r"^module ", text, re.M)) != 1 or len(header.findall(text)) != 1:
        sys.exit(f"{path}: expected one module, {module}")
    return header.sub(f"module {box}(", text, count=1)


def module_ports(path):
    with open(path) as netlist:
        return next(iter(box_definitions(netlist.read()).values()))


def box_definitions(text):
    """Ports of each module of a Verilog text, in order, with their widths."""
    found = {}
    for match in MODULE.finditer(text):
        found[match.group(1)] = PORT.findall(match.group(2))
    return found


def write_tree(out_dir, tree, netlist_dir):
    """The module netlists as one hierarchy, and the list of its parts."""
    os.makedirs(netlist_dir, exist_ok=True)
    netlist = os.path.join(netlist_dir, tree[0][0] + ".v")
    with open(netlist, "w") as hierarchy:
        for box, module, work in tree:
            hierarchy.write(named_netlist(module_netlist(out_dir, work, module), module, box))
    with open(os.path.join(netlist_dir, "parts"), "w") as listing:
        for box, module, work in tree:
            listing.write(f"{box} {module} {work} "
                          f"{sha256(module_netlist(out_dir, work, module))}\n")
        listing.write(f"hierarchy {os.path.basename(netlist)} - {sha256(netlist)}\n")
    return netlist


def check_tree(out_dir, netlist_dir, copies):
    """Whether each copy is the hierarchy of the module netlists proved equal."""
    try:
        return judge_tree(out_dir, netlist_dir, copies)
    except (OSError, ValueError, IndexError, StopIteration) as error:
        print(f"FAIL equivalence chain: {error}")
        return 1


def judge_tree(out_dir, netlist_dir, copies):
    faults = []
    with open(os.path.join(out_dir, "summary.rpt")) as summary:
        last = summary.read().strip().splitlines()[-1]
    if not last.startswith("PASS"):
        faults.append(f"proof summary: {last}")

    # A proof counts only if its log was written after the netlist it proved
    tree = []
    listed = None
    netlist = None
    with open(os.path.join(netlist_dir, "parts")) as listing:
        for line in listing:
            box, module, work, digest = line.split()
            if box == "hierarchy":
                netlist = os.path.join(netlist_dir, module)
                listed = digest
                continue
            tree.append((box, module, work))
            path = module_netlist(out_dir, work, module)
            if sha256(path) != digest:
                faults.append(f"{path}: changed since the hierarchy was written")
            log_path = os.path.join(out_dir, work + ".log")
            with open(log_path) as log:
                if f"PASS equivalence {module}\n" not in log.read():
                    faults.append(f"{work}: no passed proof in its log")
            if os.path.getmtime(log_path) <= os.path.getmtime(path):
                faults.append(f"{work}: proof older than its netlist")
    if not tree:
        faults.append(f"{netlist_dir}/parts: lists no module netlist")

    # Every child box of a proof has a netlist in the hierarchy with its ports
    ports = {box: module_ports(module_netlist(out_dir, work, module))
             for box, module, work in tree}
    for _, module, work in tree:
        with open(os.path.join(out_dir, work, "in", "ref.v.boxes")) as box_file:
            for box, box_ports in box_definitions(box_file.read()).items():
                if box in MACROS:
                    continue
                if box not in ports:
                    faults.append(f"{module}: box {box} has no netlist")
                elif ports[box] != box_ports:
                    faults.append(f"{module}: box {box} has other ports than its netlist")

    rebuilt = "".join(named_netlist(module_netlist(out_dir, work, module), module, box)
                      for box, module, work in tree)
    digest = hashlib.sha256(rebuilt.encode()).hexdigest()
    print(f"{digest}  hierarchy of {len(tree)} module netlists proved equal")
    if netlist is None or digest != listed or sha256(netlist) != digest:
        faults.append(f"{netlist}: not the hierarchy of the proved netlists")
    for copy in copies:
        copy_digest = sha256(copy) if os.path.exists(copy) else "missing"
        print(f"{copy_digest}  {copy}")
        if copy_digest == "missing":
            faults.append(f"{copy}: missing")
        elif copy_digest != digest:
            faults.append(f"{copy}: differs from the hierarchy")
    for fault in faults:
        print(f"FAIL {fault}")
    if faults:
        return 1
    print(f"PASS equivalence chain: {len(copies)} copies are the hierarchy of "
          f"{len(tree)} proved modules")
    return 0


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
    parser.add_argument("--table")
    parser.add_argument("--unit")
    parser.add_argument("--file-list")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--netlist", metavar="DIR",
                        help="folder of the hierarchy of the module netlists")
    parser.add_argument("--check", nargs="+", metavar="COPY",
                        help="compare copies of the hierarchy with the proved module netlists")
    args = parser.parse_args()

    if args.check:
        if not args.netlist:
            parser.error("--check needs --netlist")
        return check_tree(args.out, args.netlist, args.check)
    if not (args.table and args.unit and args.file_list):
        parser.error("--table, --unit and --file-list are required")

    top, top_parameters, children = read_table(args.table, args.unit)
    os.makedirs(args.out, exist_ok=True)

    # A child is proved once its parent is done, since the parent's box file
    # gives its parameters. Children start as soon as their parent ends, not
    # when the parent's whole level ends.
    done = set()
    names = {}
    rows = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        running = {}

        def submit(module, parameters, box):
            key = (module, parameters)
            names.setdefault(key, set()).add(box)
            if key in done:
                return
            done.add(key)
            kids = children.get(module, [])
            log = os.path.join(args.out, work_name(module, parameters) + ".log")
            running[pool.submit(prove, args.out, args.file_list, module,
                                list(parameters), kids, log)] = (module, parameters, kids)

        submit(top, tuple(top_parameters), top)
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
                    for box, kid, kid_parameters in child_boxes(box_file, kids):
                        submit(kid, kid_parameters, box)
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
    if failed:
        return 1

    # The top first, then each box once under the name that its parents use
    if args.netlist:
        tree = [(top, top, work_name(top, tuple(top_parameters)))]
        for (module, parameters), boxes in sorted(names.items()):
            for box in sorted(boxes - {top}):
                tree.append((box, module, work_name(module, parameters)))
        netlist = write_tree(args.out, tree, args.netlist)
        print(f"hierarchy of {len(tree)} module netlists: {netlist}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
