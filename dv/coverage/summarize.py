#!/usr/bin/env python3
# ============================================================================
# summarize.py  Per-file and per-unit RTL coverage tables
# ============================================================================
"""Merges the per-test coverage counts, applies the exclusions and writes
the RTL tables, the uncovered regions and the annotated sources.

Every test named must have left in the runs folder either its counts
(NAME.dat, with the source list of its build in NAME.deps) or the reason it
has none (NAME.missing). Only a known issue may be without counts.

A point is one counter of the simulator. Line points are straight-line
blocks of statements (a process body, a case item, an else-if body). Branch
points are the two arms of every if, including an absent else, and of every
conditional operator. A point counts as covered when any instance of its
module reached it once in any passing test.
"""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

# ============================================================================
# Units
# ============================================================================
# Each RTL file belongs to exactly one unit. A unit is measured alone by the
# tests whose run names match its own patterns.
UNITS = [
    ("csr",  ["rtl/ctrl/cpr_csr.sv"],                           ["unit-csr"],            "test-unit-csr"),
    ("cmd",  ["rtl/ctrl/cpr_cmd*.sv"],                          ["unit-cmd"],            "test-unit-cmd"),
    ("dma",  ["rtl/mem/cpr_dma*.sv"],                           ["unit-dma"],            "test-unit-dma"),
    ("gbuf", ["rtl/mem/cpr_gbuf*.sv"],                          ["unit-gbuf"],           "test-unit-gbuf"),
    ("fp8",  ["rtl/common/cpr_fp8_*.sv"],                       ["core_*"],              "test-unit-core"),
    ("ram",  ["rtl/common/cpr_ram_*.sv"],                       ["unit-ram"],            "test-unit-ram"),
    ("fifo", ["rtl/common/cpr_fifo.sv"],                        ["unit-fifo"],           "test-unit-fifo"),
    ("mpa",  ["rtl/core/cpr_mpa*.sv", "rtl/core/cpr_core.sv"],  ["core_*"],              "test-unit-core"),
    ("acc",  ["rtl/core/cpr_acc*.sv"],                          ["unit-acc"],            "test-unit-acc"),
    ("ppa",  ["rtl/core/cpr_ppa*.sv"],                          ["unit-acc", "unit-requant", "ppa_core_*"],
     "test-unit-acc, test-unit-requant, test-unit-ppacore"),
    ("red",  ["rtl/red/cpr_red*.sv"],                           ["unit-red"],            "test-unit-red"),
    ("tmu",  ["rtl/tmu/cpr_tmu*.sv"],                           ["unit-tmu"],            "test-unit-tmu"),
    ("lut",  ["rtl/lut/cpr_lut*.sv"],                           ["unit-lut"],            "test-unit-lut"),
    ("top",  ["rtl/top/*.sv"],                                  ["top-*", "reduced-*"],  "test-top, test-reduced"),
    ("pkg",  ["rtl/pkg/*.sv"],                                  [],                      "none"),
]

KNOWN_TYPES = {"line", "branch", "user", "covergroup"}
HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
REPORT_LINE = re.compile(r"^\s+(\w+)\s*:\s+([\d.]+)% \(\s*(\d+)/\s*(\d+)\)$")
PLAN_SECTION = re.compile(r"^2 Cover Points$")
PLAN_NEXT = re.compile(r"^\d+ \S")
PLAN_POINT = re.compile(r"^\s+\* - ``(c_\w+)``\s*$")
MODULE_DECL = re.compile(r"^\s*module\s+\w+", re.MULTILINE)
REGIONS_SHOWN = 5


class CoverageError(Exception):
    pass


def unit_of(path):
    for name, patterns, _, _ in UNITS:
        if any(fnmatch.fnmatch(path, p) for p in patterns):
            return name
    raise CoverageError(f"{path}: RTL file belongs to no unit in summarize.py")


# ============================================================================
# Coverage data
# ============================================================================
def parse_dat(path):
    """Return a list of (fields, count) for every record of a .dat file."""
    records = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0] != HEADER:
        raise CoverageError(f"{path}:1: missing header '{HEADER}'")
    for number, text in enumerate(lines[1:], start=2):
        match = RECORD.match(text)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line: {text[:120]!r}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            if "\x02" not in item:
                raise CoverageError(f"{path}:{number}: field without value: {item!r}")
            key, value = item.split("\x02", 1)
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise CoverageError(f"{path}:{number}: record has no '{key}' field")
        if fields["t"] not in KNOWN_TYPES:
            raise CoverageError(f"{path}:{number}: unexpected point type {fields['t']!r}")
        records.append((fields, int(match.group(2))))
    return records


def parse_lines(spec):
    """Expand an S field such as '162-177,183' into a set of line numbers."""
    result = set()
    for part in spec.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        result.update(range(int(low), int(high or low) + 1))
    return result


class Point:
    def __init__(self, fields):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.column = fields.get("n", "")
        self.kind = fields["t"]
        self.comment = fields.get("o", "")
        self.page = fields.get("page", "")
        self.lines = set()
        self.count = 0
        self.instances = set()
        self.excluded = None

    @property
    def key(self):
        return (self.file, self.line, self.column, self.kind, self.comment)


def collect_rtl(records, points):
    """Fold the records of rtl/ into one point per source position."""
    for fields, count in records:
        if fields["t"] not in ("line", "branch") or not fields["f"].startswith("rtl/"):
            continue
        probe = Point(fields)
        point = points.setdefault(probe.key, probe)
        point.lines |= parse_lines(fields.get("S", ""))
        point.count += count
        point.instances.add(fields.get("h", ""))
    return points


def collect_cover(records):
    """Cover properties and covergroup bins of the design and testbench."""
    cover = {}
    for fields, count in records:
        if fields["t"] not in ("user", "covergroup"):
            continue
        key = (fields["f"], int(fields["l"]), fields.get("o", ""), fields.get("bin", ""),
               fields.get("h", "") if fields["t"] == "covergroup" else "")
        cover[key] = cover.get(key, 0) + count
    return cover


# ============================================================================
# Exclusions
# ============================================================================
def parse_exclusions(path):
    """Blocks of file, match, through, point, nth, lines and reason lines."""
    entries = []
    block = {}
    start = 0

    def close(number):
        if not block:
            return
        for key in ("file", "match", "reason"):
            if not block.get(key):
                raise CoverageError(f"{path}:{start}: exclusion without '{key}'")
        block["expect"] = block.get("lines", "1")
        if block["expect"] != "any" and not block["expect"].isdigit():
            raise CoverageError(f"{path}:{start}: 'lines' must be a number or 'any'")
        block["where"] = f"{path}:{start}"
        entries.append(dict(block))
        block.clear()

    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("#"):
            continue
        if not stripped:
            close(number)
            continue
        if text[0].isspace() and block.get("_last") == "reason":
            block["reason"] += " " + stripped
            continue
        key, colon, value = stripped.partition(":")
        if not colon or key not in ("file", "match", "through", "point", "nth", "lines", "reason"):
            raise CoverageError(f"{path}:{number}: unparsed line: {text!r}")
        if not block:
            start = number
        block[key] = value.strip()
        block["_last"] = key
    close(len(lines))
    return entries


def apply_exclusions(entries, points, sources):
    """Mark excluded points. A stale or reached exclusion is an error."""
    errors = []
    for entry in entries:
        files = sorted(f for f in sources if fnmatch.fnmatch(f, entry["file"]))
        if not files:
            errors.append(f"{entry['where']}: {entry['file']} names no measured RTL file")
            continue
        entry["points"], entry["places"] = 0, []
        measured = {p.file for p in points.values()}
        if not any(f in measured for f in files):
            continue
        pattern = entry["match"]
        if pattern.startswith("re:"):
            regex = re.compile(pattern[3:].strip())
            test = lambda line, r=regex: r.fullmatch(line.strip()) is not None
        else:
            test = lambda line, t=pattern: line.strip() == t
        starts = [(f, n) for f in files for n, line in enumerate(sources[f], start=1) if test(line)]
        if entry["expect"] != "any" and len(starts) != int(entry["expect"]):
            errors.append(f"{entry['where']}: '{pattern}' found on {len(starts)} lines, "
                          f"expected {entry['expect']}")
            continue
        if "nth" in entry:
            if not entry["nth"].isdigit() or not 1 <= int(entry["nth"]) <= len(starts):
                errors.append(f"{entry['where']}: 'nth' must pick one of the {len(starts)} lines")
                continue
            starts = [starts[int(entry["nth"]) - 1]]
        places = set(starts)
        for path, number in starts:
            if "through" not in entry:
                continue
            text = sources[path]
            ends = [n for n in range(number, len(text) + 1) if text[n - 1].strip() == entry["through"]]
            if not ends:
                errors.append(f"{entry['where']}: no '{entry['through']}' after {path}:{number}")
                continue
            places.update((path, n) for n in range(number, ends[0] + 1))
        hits = [p for p in points.values() if (p.file, p.line) in places and
                entry.get("point", p.comment) == p.comment]
        if not hits:
            errors.append(f"{entry['where']}: no coverage point on the matched lines")
        for point in hits:
            if point.count:
                errors.append(f"{entry['where']}: {point.file}:{point.line} is excluded "
                              f"but was reached {point.count} times")
            point.excluded = entry["reason"]
        entry["points"] = len(hits)
        entry["places"] = sorted({(p.file, p.line) for p in hits})
    if errors:
        raise CoverageError("\n".join(errors))


# ============================================================================
# Build inputs
# ============================================================================
def read_filelist(path, seen=None):
    seen = seen if seen is not None else []
    for raw in Path(path).read_text(encoding="utf-8").splitlines():
        line = raw.split("//")[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-f "):
            read_filelist(line[3:].strip(), seen)
        elif line.startswith("-"):
            raise CoverageError(f"{path}: unexpected option in file list: {line}")
        elif line not in seen:
            seen.append(line)
    return seen


def built_files(dats):
    """RTL files read by the builds of the passing tests. A design or
    testbench source newer than a test's counts is an error."""
    files = set()
    stale = []
    for counted in dats:
        dep = counted.with_suffix(".deps")
        measured = counted.stat().st_mtime
        for word in dep.read_text(encoding="utf-8").split():
            if not word.startswith(("rtl/", "dv/")):
                continue
            if word.startswith("rtl/"):
                files.add(word)
            if Path(word).stat().st_mtime > measured:
                stale.append(f"{word} changed after {counted.stem} ran")
    if stale:
        raise CoverageError("sources newer than their counts:\n  " + "\n  ".join(sorted(set(stale))))
    return files


def check_tests(names, runs_dir):
    """Counts files of the tests named, the reasons of those without, and
    the problems: a test that did not run, failed or passed without counts."""
    dats, without, problems, not_run = [], [], [], []
    for name in names:
        counted = runs_dir / f"{name}.dat"
        missing = runs_dir / f"{name}.missing"
        if missing.is_file():
            reason = missing.read_text(encoding="utf-8").strip()
            without.append(reason)
            if not reason.startswith(f"{name}: known issue"):
                problems.append(reason)
        elif not counted.is_file():
            not_run.append(name)
        elif not counted.with_suffix(".deps").is_file():
            problems.append(f"{name}: counts without the source list of its build")
        else:
            dats.append(counted)
    if not_run:
        shown = ", ".join(not_run[:3]) + (f" and {len(not_run) - 3} more" if len(not_run) > 3 else "")
        problems.append(f"{len(not_run)} tests left neither counts nor a reason: {shown}")
    return dats, without, problems, not_run


def merge(tool, dats, merged):
    """Merge the counts of the passing tests with the tool."""
    merged.unlink(missing_ok=True)
    result = subprocess.run([tool, "--write", str(merged)] + [str(d) for d in dats],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0 or not merged.is_file():
        raise CoverageError(f"{tool} --write failed:\n{result.stdout}{result.stderr}")


def plan_points(path):
    """Cover point names of the test plan's section 2 tables."""
    names = []
    inside = False
    for text in Path(path).read_text(encoding="utf-8").splitlines():
        if PLAN_SECTION.match(text):
            inside = True
            continue
        if inside and PLAN_NEXT.match(text):
            break
        match = PLAN_POINT.match(text) if inside else None
        if match:
            names.append(match.group(1))
    if not names:
        raise CoverageError(f"{path}: no cover point found in section 2")
    return names


# ============================================================================
# Figures
# ============================================================================
def tally(points, predicate=lambda p: True):
    counts = {"line": [0, 0], "branch": [0, 0]}
    for point in points:
        if point.excluded or not predicate(point):
            continue
        counts[point.kind][1] += 1
        counts[point.kind][0] += 1 if point.count else 0
    return counts


def percent(pair):
    hit, total = pair
    return 100.0 * hit / total if total else None


def cell(pair):
    value = percent(pair)
    return "-" if value is None else f"{value:5.1f} ({pair[0]}/{pair[1]})"


def regions(points, sources):
    """Group uncovered points of each file into runs of nearby lines."""
    by_file = defaultdict(list)
    for point in points:
        if not point.count and not point.excluded:
            by_file[point.file].append(point)
    found = []
    for path, group in by_file.items():
        group.sort(key=lambda p: (p.line, p.column))
        current = None
        for point in group:
            if current and point.line <= current["high"] + 3:
                current["high"] = point.line
                current["points"].append(point)
            else:
                current = {"file": path, "low": point.line, "high": point.line, "points": [point]}
                found.append(current)
    for region in found:
        text = sources.get(region["file"], [])
        first = text[region["low"] - 1].strip() if region["low"] <= len(text) else ""
        region["text"] = first[:60]
    found.sort(key=lambda r: (-len(r["points"]), -(r["high"] - r["low"]), r["file"], r["low"]))
    return found


def table(rows, header):
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    lines = ["  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip()]
    lines.append("  ".join("-" * w for w in widths))
    for row in rows:
        lines.append("  ".join(str(c).ljust(w) for c, w in zip(row, widths)).rstrip())
    return lines


# ============================================================================
# Simulator's own report of the filtered counts
# ============================================================================
def write_filtered(points, path):
    """One record per source position, so the tool's summary counts as we do."""
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(HEADER + "\n")
        for point in sorted(points.values(), key=lambda p: p.key):
            if point.excluded:
                continue
            module = Path(point.file).stem
            fields = [("f", point.file), ("l", str(point.line)), ("n", point.column),
                      ("t", point.kind), ("page", f"v_{point.kind}/{module}"),
                      ("o", point.comment)]
            if point.lines:
                fields.append(("S", compress(point.lines)))
            fields.append(("h", module))
            key = "".join(f"\x01{k}\x02{v}" for k, v in fields)
            handle.write(f"C '{key}' {point.count}\n")


def compress(numbers):
    ordered = sorted(numbers)
    parts = []
    low = high = ordered[0]
    for number in ordered[1:]:
        if number == high + 1:
            high = number
            continue
        parts.append(f"{low}-{high}" if high > low else str(low))
        low = high = number
    parts.append(f"{low}-{high}" if high > low else str(low))
    return ",".join(parts)


def tool_summary(tool, filtered, annotated):
    """Run the tool's summary and annotation and parse every line it prints."""
    result = subprocess.run([tool, "--annotate", str(annotated), "--annotate-min", "1",
                             "--report", "summary", str(filtered)],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise CoverageError(f"{tool} failed:\n{result.stdout}{result.stderr}")
    figures = {}
    for text in result.stdout.splitlines():
        match = REPORT_LINE.match(text)
        if match:
            kind = match.group(1)
            pair = (int(match.group(3)), int(match.group(4)))
            if figures.setdefault(kind, pair) != pair:
                raise CoverageError(f"{tool}: two different {kind} totals")
            continue
        if text in ("Coverage Summary:", "Annotation Summary:") or \
                text.startswith("See lines with '%00' in ") or \
                re.match(r"^\s+lines with all attached points covered : [\d.]+%\s+\(\d+/\d+\)$", text):
            continue
        raise CoverageError(f"{tool}: unparsed output line: {text!r}")
    for kind in ("line", "branch"):
        if kind not in figures:
            raise CoverageError(f"{tool}: no {kind} total in its summary")
    return figures


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--tests", required=True, help="names of the tests that must have run")
    parser.add_argument("--runs", required=True, help="folder of per-test .dat, .deps and .missing")
    parser.add_argument("--merged", required=True, help="merged .dat file to write")
    parser.add_argument("--filelist", action="append", required=True, help="RTL file list")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, required=True, help="percent for lines and branches")
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--out", required=True)
    parser.add_argument("--testplan", required=True, help="test plan listing the cover points")
    args = parser.parse_args()

    out = Path(args.out)
    failures = []

    # Tests
    names = args.tests.split()
    if not names:
        raise CoverageError("no test named")
    runs_dir = Path(args.runs)
    dats, missing, test_problems, not_run = check_tests(names, runs_dir)
    failures += test_problems
    if not dats:
        raise CoverageError(f"no passing test left counts in {runs_dir}")
    extra = sorted({d.stem for d in runs_dir.glob("*.dat")} - set(names))

    # Inputs that must be present before any figure is drawn
    entries = parse_exclusions(args.exclusions)
    planned = plan_points(args.testplan)

    # Design files and what was built
    design = []
    for filelist in args.filelist:
        for path in read_filelist(filelist):
            if path.startswith("rtl/") and path not in design:
                design.append(path)
    built = built_files(dats)
    sources = {path: Path(path).read_text(encoding="utf-8").splitlines() for path in design}

    # Merged counts
    merge(args.tool, dats, Path(args.merged))
    merged = parse_dat(args.merged)
    points = collect_rtl(merged, {})
    cover = collect_cover(merged)
    if not points:
        raise CoverageError(f"{args.merged}: the merge holds no point of rtl/")
    for point in points.values():
        if point.file not in sources:
            if not Path(point.file).is_file():
                raise CoverageError(f"{point.file}: counted but not found")
            sources[point.file] = Path(point.file).read_text(encoding="utf-8").splitlines()
        unit_of(point.file)

    # Per-test counts
    runs = {dat.stem: collect_rtl(parse_dat(dat), {}) for dat in dats}

    # Exclusions
    apply_exclusions(entries, points, sources)

    # Files not measured
    per_file = defaultdict(list)
    for point in points.values():
        per_file[point.file].append(point)
    unmeasured = []
    structural = []
    for path in design:
        if path in per_file:
            continue
        if path not in built:
            unmeasured.append((path, "no passing test was built from it"))
        elif MODULE_DECL.search("\n".join(sources[path])):
            structural.append(path)

    # Per-unit table
    lines = []
    header = ["Unit", "Files", "Line, all tests", "Branch, all tests",
              "Line, own testbench", "Branch, own testbench", "Own testbench"]
    rows = []
    for name, patterns, own, target in UNITS:
        files = sorted({p for p in list(per_file) + design if unit_of(p) == name})
        if not files:
            continue
        merged_counts = tally(points.values(), lambda p, n=name: unit_of(p.file) == n)
        own_hit = set()
        for run, run_points in runs.items():
            if any(fnmatch.fnmatch(run, pattern) for pattern in own):
                own_hit.update(key for key, point in run_points.items() if point.count)
        own_points = []
        for key, point in points.items():
            if unit_of(point.file) == name:
                copy = Point({"f": point.file, "l": str(point.line), "t": point.kind})
                copy.count = 1 if key in own_hit else 0
                copy.excluded = point.excluded
                own_points.append(copy)
        own_counts = tally(own_points) if own else None
        rows.append([name, len(files), cell(merged_counts["line"]), cell(merged_counts["branch"]),
                     cell(own_counts["line"]) if own else "-",
                     cell(own_counts["branch"]) if own else "-", target])
    total = tally(points.values())
    rows.append(["total", len(set(per_file) | set(design)), cell(total["line"]), cell(total["branch"]), "", "", ""])
    lines.append("Line and branch coverage of rtl/ by unit, in percent (covered/points)")
    lines.append("")
    lines += table(rows, header)
    lines.append("")

    # Per-file table
    rows = []
    for path in sorted(set(per_file) | set(design)):
        counts = tally(per_file.get(path, []))
        excluded = sum(1 for p in per_file.get(path, []) if p.excluded)
        rows.append([path, unit_of(path), cell(counts["line"]), cell(counts["branch"]), excluded])
    lines.append("Line and branch coverage by file, all tests")
    lines.append("")
    lines += table(rows, ["File", "Unit", "Line", "Branch", "Excluded points"])
    lines.append("")

    # Largest uncovered regions
    lines.append(f"Largest uncovered regions, up to {REGIONS_SHOWN} a unit")
    lines.append("")
    found = regions(points.values(), sources)
    for name, _, _, _ in UNITS:
        mine = [r for r in found if unit_of(r["file"]) == name][:REGIONS_SHOWN]
        for region in mine:
            kinds = ",".join(sorted({p.kind for p in region["points"]}))
            lines.append(f"  {name:5} {region['file']}:{region['low']}-{region['high']}  "
                         f"{len(region['points'])} {kinds} points  {region['text']}")
    lines.append("")

    # Exclusions applied
    lines.append("Exclusions")
    lines.append("")
    if not entries:
        lines.append("  none")
    for entry in entries:
        state = "" if entry["places"] else ", file not measured"
        lines.append(f"  {entry['file']}  '{entry['match']}'  {entry['points']} points{state}")
        lines.append(f"      {entry['reason']}")
        for path, number in entry["places"]:
            lines.append(f"      {path}:{number}")
    lines.append("")

    # Cover points
    lines.append("Cover points (cover properties and covergroup bins)")
    lines.append("")
    unhit = sorted(k for k, c in cover.items() if not c)
    lines.append(f"  {len(cover) - len(unhit)} of {len(cover)} reached")
    for key in unhit:
        lines.append(f"  not reached: {key[0]}:{key[1]} {key[2]} {key[3]}".rstrip())
    if not cover:
        failures.append("cover points: none in the design or the testbenches")
    elif unhit:
        failures.append(f"cover points: {len(unhit)} not reached")

    # Test plan's points by name, reached in any build
    reached = defaultdict(int)
    for key, count in cover.items():
        reached[key[2]] += count
    absent = [name for name in planned if name not in reached]
    missed = [name for name in planned if name in reached and not reached[name]]
    lines.append(f"  test plan: {len(planned) - len(absent) - len(missed)} of {len(planned)} reached")
    for name in absent:
        lines.append(f"  not counted: {name}, in the test plan but in no counts")
    if absent or missed:
        failures.append(f"test plan: {len(absent) + len(missed)} of its {len(planned)} cover points "
                        f"not reached")
    lines.append("")

    # Tests, runs without counts and files not measured
    lines.append(f"Tests: {len(names)} named, {len(runs)} merged")
    for text in missing:
        lines.append(f"  not merged: {text}")
    for name in not_run:
        lines.append(f"  not run: {name}")
    if extra:
        lines.append(f"  ignored: {len(extra)} counts of tests not in the lists, such as {extra[0]}")
    for path in structural:
        lines.append(f"  no points: {path}, modules without processes or conditions")
    for path, reason in unmeasured:
        lines.append(f"  not measured: {path}, {reason}")
    if unmeasured:
        failures.append(f"{len(unmeasured)} RTL files not measured")
    lines.append("")

    # Cross-check against the tool's own summary of the same points
    out.mkdir(parents=True, exist_ok=True)
    filtered = out / "rtl.dat"
    write_filtered(points, filtered)
    figures = tool_summary(args.tool, filtered, out / "annotated")
    for kind in ("line", "branch"):
        if tuple(figures[kind]) != tuple(total[kind]):
            raise CoverageError(f"{kind} total {total[kind]} disagrees with the tool's {figures[kind]}")

    # Verdict
    for kind in ("line", "branch"):
        value = percent(total[kind])
        if value is None:
            failures.append(f"{kind}: no points")
        elif value < args.target:
            failures.append(f"{kind} coverage {value:.1f}% is below the specification's {args.target:g}%")
    lines.append(f"Target: {args.target:g}% of line and of branch points in rtl/")
    for kind in ("line", "branch"):
        lines.append(f"  {kind:6} {cell(total[kind])}")
    for text in failures:
        lines.append(f"FAIL {text}")
    if not failures:
        lines.append("PASS coverage")

    report = "\n".join(lines) + "\n"
    (out / "summary.txt").write_text(report, encoding="utf-8")
    with open(out / "uncovered.txt", "w", encoding="utf-8") as handle:
        for region in found:
            handle.write(f"{region['file']}:{region['low']}-{region['high']}  {unit_of(region['file'])}\n")
            text = sources.get(region["file"], [])
            for point in region["points"]:
                source = text[point.line - 1].strip() if point.line <= len(text) else ""
                handle.write(f"    {point.line}:{point.column} {point.kind} {point.comment}  {source}\n")
    sys.stdout.write(report)
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"FAIL coverage summary: {error}", file=sys.stderr)
        sys.exit(2)
