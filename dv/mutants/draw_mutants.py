#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py  Draw mutant lines and print new table rows
# ============================================================================
"""Draw one-line RTL faults for the mutant table.

Candidate lines of every unit are listed, shuffled once by shuf(1) with a
random source made from the seed, and taken in that order until each unit has
its share and half of the rows are control lines. Each line gets one operator
from OPERATORS, picked by a second seeded shuf among the operators that change
its text. Files are read as committed at --rev (HEAD unless told), so a draw
does not depend on work in progress. With --since, only the lines added or
changed after that revision are drawn. Lines already in the table are skipped,
and the new rows are printed (or appended with --append). Existing rows are
never rewritten.

Example:
  draw_mutants.py --seed 1 --count 10 --table dv/mutants/mutants.tsv \\
      --unit csr test-unit-csr rtl/ctrl/cpr_csr.sv \\
      --unit common test-unit-fifo rtl/common/cpr_fifo.sv \\
             rtl/common/cpr_ram_sp.sv=test-unit-ram
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

# ============================================================================
# Table format
# ============================================================================
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "test", "status", "note"]


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    out = []
    i = 0
    while i < len(text):
        if text[i] == "\\" and i + 1 < len(text):
            out.append("\t" if text[i + 1] == "t" else text[i + 1])
            i += 2
        else:
            out.append(text[i])
            i += 1
    return "".join(out)


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            raw = raw.rstrip("\n")
            if not raw or raw.startswith("#"):
                continue
            fields = raw.split("\t")
            if fields[0] == "id":
                if fields != COLUMNS:
                    sys.exit(f"{path}:{number}: header differs from {COLUMNS}")
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
            row = dict(zip(COLUMNS, fields))
            row["old"] = unescape(row["old"])
            row["new"] = unescape(row["new"])
            row["line"] = int(row["line"])
            rows.append(row)
    return rows


def format_row(row):
    fields = []
    for name in COLUMNS:
        value = row[name]
        value = escape(value) if name in ("old", "new") else str(value)
        fields.append(value)
    return "\t".join(fields)


# ============================================================================
# Candidate lines
# ============================================================================
DECLARATION = re.compile(
    r"^\s*(module|endmodule|import|parameter|localparam|typedef|input|output|"
    r"inout|logic|wire|reg|genvar|function|endfunction|task|endtask|"
    r"always_ff|always_comb|always_latch|initial|final|begin|end|endcase|"
    r"default\s*:\s*begin|for\s*\(|generate|endgenerate|struct|enum|union|"
    r"`)\b")
CHECKER = re.compile(r"\b(assert|assume|cover|property|sequence)\b|\$(error|fatal|warning|"
                     r"info|display|isunknown|past)\b")
GENERATE_IF = re.compile(r"\bbegin\s*:\s*\w+")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|unique\s+case|unique0\s+case|"
                       r"priority\s+case|case|casez)\s*\(")
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?([A-Za-z_][\w.\[\]:+\-*' ]*?)\s*"
                        r"(<=|\|=|&=|\^=|\+=|-=|=)(?!=)\s*(.*?);\s*$")
CASE_ITEM = re.compile(r"^\s*((?:==|!=|<=|>=|[^?:;=\[\]])+?)\s*:(?!:)\s*(.*)$")
TYPED_DECLARATION = re.compile(r"^\s*\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*"
                               r"(\s*,\s*\w+)*\s*;\s*$")
OPERATOR_CHARS = re.compile(r"(&&|\|\||==|!=|<=|>=|[-+!~&|^<>*])")
CONNECTION = re.compile(r"^\s*\.(\w+)\s*\((.*)\)\s*,?\s*$")
ASSERTION_SECTION = re.compile(r"^\s*//\s*Assertions\b")

CONTROL_NAME = re.compile(
    r"(state|fsm|valid|vld|ready|rdy|req|ack|grant|gnt|busy|done|start|stop|stall|"
    r"flush|abort|err|irq|full|empty|count|cnt|ptr|sel|last|first|pend|hold|take|"
    r"push|pop|fire|issue|enable|active|free|arrive|older|retire|credit|kick|rst|"
    r"(^|_)(en|go|end|st|ok|hit)(_|$))", re.IGNORECASE)
HANDSHAKE_NAME = re.compile(r"(valid|ready|vld|rdy|grant|gnt|req|ack)", re.IGNORECASE)
DATA_NAME = re.compile(r"(data|sum|prod|result|value|payload|operand|weight|word|addr|mem)",
                       re.IGNORECASE)


def name_class(name):
    """Class of a target or port name, taken without its selects."""
    base = re.sub(r"\[[^\]]*\]", "", name.replace("assign", "").strip())
    if HANDSHAKE_NAME.search(base):
        return "control"
    if DATA_NAME.search(base):
        return "datapath"
    return "control" if CONTROL_NAME.search(base) else "datapath"


def strip_comment(text):
    """Code part of a line, without a trailing // comment."""
    index = text.find("//")
    return text if index < 0 else text[:index]


def read_source(path, revision):
    """Lines of a file, from the work tree or from a git revision."""
    if revision:
        text = subprocess.run(["git", "show", f"{revision}:{path}"], capture_output=True,
                              text=True, check=True).stdout
    else:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
    return text.split("\n")


def changed_lines(path, since, revision):
    """Numbers of the lines of a file added or changed after revision since."""
    target = [revision] if revision else []
    diff = subprocess.run(["git", "diff", "-U0", since, *target, "--", path],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def candidate_lines(path, revision=None):
    """(line number, text, class) of every line that may be mutated."""
    lines = read_source(path, revision)
    result = []
    in_block_comment = False
    in_assertions = False
    for number, text in enumerate(lines, 1):
        if ASSERTION_SECTION.match(text):
            in_assertions = True
        if in_assertions:
            continue
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
            continue
        if text.lstrip().startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        code = strip_comment(text)
        if not code.strip() or "/*" in code:
            continue
        if DECLARATION.match(code) or TYPED_DECLARATION.match(code) or CHECKER.search(code):
            continue
        if CONDITION.match(code) and GENERATE_IF.search(code) and "if" in code.split("(")[0]:
            continue
        kind = classify(code)
        if kind is None:
            continue
        result.append((number, text, kind))
    return result


def has_operator(code):
    """True when an operator stands outside every [...] select."""
    outside = outside_brackets(code)
    return any(match.start() in outside for match in OPERATOR_CHARS.finditer(code))


def classify(code):
    """control, datapath, or None for a line that is not logic."""
    if CONDITION.match(code):
        return "control"
    match = CASE_ITEM.match(code)
    if match and not code.lstrip().startswith("."):
        statement = match.group(2).strip()
        if statement in ("", "begin") or statement.startswith("begin"):
            return "control" if match.group(1).strip() != "default" else None
        return classify(" " + statement)
    match = ASSIGNMENT.match(code)
    if match:
        return name_class(match.group(2))
    match = CONNECTION.match(code)
    if match:
        if not re.search(r"[!~&|^+\-=<>?]", match.group(2)):
            return None
        return name_class(match.group(1))
    if re.match(r"^\s*return\b", code):
        return "datapath"
    # Continuation of a statement begun on an earlier line
    if has_operator(code) and not re.search(r"\bbegin\s*$", code):
        return "control" if CONTROL_NAME.search(code) else "datapath"
    return None


# ============================================================================
# Operators
# ============================================================================
# Each takes the code part of a line and returns the mutated code or None.


def outside_brackets(code):
    """Index set of characters outside [...] selects."""
    depth = 0
    outside = set()
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif depth == 0:
            outside.add(index)
    return outside


def expression_start(code):
    """Index where the expression part of a line starts."""
    match = re.match(r"^\s*(end\s+)?(else\s+)?(if|case|unique\s+case)\s*\(", code)
    if match:
        return match.end()
    match = ASSIGNMENT.match(code)
    if match:
        return match.start(4)
    match = CONNECTION.match(code)
    if match:
        return match.start(2)
    match = re.match(r"^\s*return\b", code)
    if match:
        return match.end()
    return 0


def matching_paren(code, open_index):
    depth = 0
    for index in range(open_index, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def op_invert_condition(code):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    close = matching_paren(code, match.end() - 1)
    if close is None:
        return None
    inner = code[match.end():close]
    return code[:match.end()] + "!(" + inner + ")" + code[close:]


def op_swap_and_or(code):
    start = expression_start(code)
    match = re.compile(r"&&|\|\|").search(code, start)
    if not match:
        return None
    swap = "||" if match.group(0) == "&&" else "&&"
    return code[:match.start()] + swap + code[match.end():]


def op_swap_eq_ne(code):
    start = expression_start(code)
    match = re.compile(r"(?<![=!<>])(==|!=)(?!=)").search(code, start)
    if not match:
        return None
    swap = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + swap + code[match.end():]


def op_swap_add_sub(code):
    start = expression_start(code)
    outside = outside_brackets(code)
    for match in re.compile(r"(?<=[\w)\]'])\s*([+\-])(?![+\-:=])").finditer(code, start):
        index = match.start(1)
        if index in outside and code[index - 1:index + 1] not in ("++", "--"):
            swap = "-" if match.group(1) == "+" else "+"
            return code[:index] + swap + code[index + 1:]
    return None


def op_off_by_one(code):
    start = expression_start(code)
    outside = outside_brackets(code)
    pattern = re.compile(r"(?<![\w'$])(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)|(?<![\w'$.])(\d+)(?![\w'.])")
    for match in pattern.finditer(code, start):
        if match.start() not in outside:
            continue
        if match.group(1):
            width = int(match.group(1))
            base = {"d": 10, "h": 16, "b": 2}[match.group(3).lower()]
            digits = match.group(4).replace("_", "")
            value = int(digits, base)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            text = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
            new = f"{match.group(1)}'{match.group(2)}{match.group(3)}{text}"
        else:
            new = str(int(match.group(5)) + 1)
        return code[:match.start()] + new + code[match.end():]
    return None


def op_drop_term(code):
    start = expression_start(code)
    match = re.compile(r"\s*(&&|\|\|)\s*").search(code, start)
    if not match:
        return None
    depth = 0
    end = match.end()
    while end < len(code):
        char = code[end]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and (char in ";?," or code.startswith("&&", end)
                             or code.startswith("||", end)):
            break
        end += 1
    while end > match.end() and code[end - 1] == " ":
        end -= 1
    if end == match.end():
        return None
    return code[:match.start()] + code[end:]


def op_bit_index(code):
    for match in re.compile(r"(?<=[\w\]])\[(\d+)\]").finditer(code):
        value = int(match.group(1))
        new = value - 1 if value > 0 else value + 1
        return code[:match.start(1)] + str(new) + code[match.end(1):]
    return None


def op_stuck_at(code):
    match = ASSIGNMENT.match(code)
    if not match or match.group(3) not in ("=", "<="):
        return None
    rhs = match.group(4).strip()
    new = "'1" if rhs in ("'0", "0", "1'b0") else "'0"
    return code[:match.start(4)] + new + code[match.end(4):]


def op_drop_not(code):
    start = expression_start(code)
    match = re.compile(r"(!|~)(?!=)").search(code, start)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


def op_swap_lt_le(code):
    start = expression_start(code)
    pattern = re.compile(r"(?<![<>=\-|])(<=|>=|<|>)(?![<>=])")
    match = pattern.search(code, start)
    # A <= right after a statement's target is a nonblocking assignment
    while match and match.group(1) == "<=" and re.match(r"^\s*[\w.\[\]:+\-*' ]+$",
                                                        code[:match.start()]):
        match = pattern.search(code, match.end())
    if not match:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
    return code[:match.start()] + swap + code[match.end():]


OPERATORS = {
    "invert-condition": op_invert_condition,
    "swap-and-or": op_swap_and_or,
    "swap-eq-ne": op_swap_eq_ne,
    "swap-lt-le": op_swap_lt_le,
    "swap-add-sub": op_swap_add_sub,
    "off-by-one": op_off_by_one,
    "drop-term": op_drop_term,
    "drop-not": op_drop_not,
    "bit-index": op_bit_index,
    "stuck-at": op_stuck_at,
}


def mutations(text):
    """{operator: new line} for every operator that changes the line."""
    code = strip_comment(text)
    comment = text[len(code):]
    result = {}
    for name, operator in OPERATORS.items():
        new = operator(code)
        if new is not None and new != code:
            result[name] = new + comment
    return result


# ============================================================================
# Seeded shuffle
# ============================================================================
def random_source(seed, directory):
    """A file of bytes derived from the seed, for shuf --random-source."""
    path = os.path.join(directory, "random_source")
    with open(path, "wb") as handle:
        for block in range(1 << 14):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuf(items, source):
    result = subprocess.run(["shuf", f"--random-source={source}"],
                            input="".join(item + "\n" for item in items),
                            capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


# ============================================================================
# Draw
# ============================================================================
def shares(weights, count):
    """Largest-remainder split of count in proportion to weights."""
    total = sum(weights.values())
    exact = {name: count * weight / total for name, weight in weights.items()}
    share = {name: int(value) for name, value in exact.items()}
    rest = sorted(weights, key=lambda name: (share[name] - exact[name], name))
    for name in rest[:count - sum(share.values())]:
        share[name] += 1
    return share


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--unit", nargs="+", action="append", required=True,
                        metavar=("NAME TEST", "FILE"),
                        help="unit name, its make target and its RTL files; FILE=TARGET "
                        "gives one file a target of its own")
    parser.add_argument("--rev", default="HEAD",
                        help="git revision to read, or an empty string for the work tree")
    parser.add_argument("--since", default="",
                        help="draw only lines added or changed after this git revision")
    parser.add_argument("--status", default="pending", help="status of the new rows")
    parser.add_argument("--stats", action="store_true",
                        help="print candidate lines per unit and stop")
    parser.add_argument("--append", action="store_true", help="append the rows to the table")
    args = parser.parse_args()

    units = {}
    for spec in args.unit:
        if len(spec) < 3:
            parser.error("--unit takes a name, a make target and at least one file")
        units[spec[0]] = (spec[1], spec[2:])

    table = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in table}

    pool = {}
    for unit, (unit_test, files) in units.items():
        for spec in files:
            path, _, test = spec.partition("=")
            test = test or unit_test
            fresh = changed_lines(path, args.since, args.rev) if args.since else None
            for number, text, kind in candidate_lines(path, args.rev):
                if (path, number) in taken or not mutations(text):
                    continue
                if fresh is not None and number not in fresh:
                    continue
                pool[f"{path}:{number}"] = (unit, test, path, number, text, kind)

    weights = {unit: 0 for unit in units}
    for unit, *_ in pool.values():
        weights[unit] += 1
    if args.stats:
        for unit in units:
            control = sum(1 for entry in pool.values() if entry[0] == unit and entry[5] == "control")
            print(f"{unit}\t{weights[unit]}\tcontrol {control}")
        return

    share = shares({unit: weight for unit, weight in weights.items() if weight}, args.count)
    class_share = {"control": args.count // 2, "datapath": args.count - args.count // 2}

    with tempfile.TemporaryDirectory() as scratch:
        order = shuf(sorted(pool), random_source(args.seed, scratch))
        chosen = []
        for key in order:
            unit, test, path, number, text, kind = pool[key]
            if share.get(unit, 0) == 0 or class_share[kind] == 0:
                continue
            share[unit] -= 1
            class_share[kind] -= 1
            chosen.append(pool[key])
            if len(chosen) == args.count:
                break
        if len(chosen) < args.count:
            sys.exit(f"only {len(chosen)} lines fit the shares, left {share} {class_share}")

        numbers = [int(row["id"][1:]) for row in table]
        next_id = max(numbers, default=0) + 1
        rows = []
        for unit, test, path, number, text, kind in chosen:
            options = mutations(text)
            source = random_source(f"{args.seed}:{path}:{number}", scratch)
            operator = shuf(sorted(options), source)[0]
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": number,
                         "class": kind, "operator": operator, "old": text,
                         "new": options[operator], "test": test, "status": args.status,
                         "note": f"seed {args.seed}"})
            next_id += 1

    lines = [format_row(row) for row in rows]
    if args.append:
        new_table = not os.path.exists(args.table)
        with open(args.table, "a", encoding="utf-8") as handle:
            if new_table:
                handle.write("\t".join(COLUMNS) + "\n")
            for line in lines:
                handle.write(line + "\n")
    for line in lines:
        print(line)


if __name__ == "__main__":
    main()
