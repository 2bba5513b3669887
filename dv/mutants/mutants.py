#!/usr/bin/env python3
"""Draw, check and run the one-line RTL mutants of dv/mutants/mutants.tsv."""

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
UNITS = HERE / "units.tsv"
WAIVERS = HERE / "waivers.tsv"
TESTS_LIST = ROOT / "dv" / "tests.list"

COLUMNS = ["id", "unit", "class", "operator", "file", "line", "old", "new", "test"]

TABLE_HEADER = [
    "# Deliberate test bugs. Every row is a fault planted on purpose to check",
    "# that the named test catches it. Rows are applied to a copy of the tree by",
    "# mutants.py and never to the product. A row leaves the table only when it",
    "# does not build or its line is gone, and later draws only add rows.",
]

SEED = "jsh-mutants-1"

CONTROL_OPERATORS = [
    "invert_condition",
    "swap_eq_ne",
    "swap_lt_le",
    "drop_term",
    "stuck_reset",
    "flip_bit",
]
DATA_OPERATORS = [
    "swap_add_sub",
    "off_by_one",
    "swap_and_or",
    "swap_lt_le",
    "drop_term",
]
OPERATORS = [
    "invert_condition",
    "swap_eq_ne",
    "swap_lt_le",
    "swap_add_sub",
    "drop_term",
    "stuck_reset",
    "off_by_one",
    "flip_bit",
    "swap_and_or",
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|unique|priority)\b|&&|\|\||==|!=|!(?!=)|\?"
    r"|valid|ready|state|busy|full|empty|stall|grant|gate|enable|_en\b|rst"
    r"|done|start|stop|pending|lock|late|refus|ack\b|req\b|push|pop|we\b|irq|error|flag|sel\b"
)
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|import\b|module\b|endmodule\b|input\b|output\b|inout\b"
    r"|parameter\b|localparam\b|typedef\b|function\b|endfunction\b|task\b"
    r"|endtask\b|genvar\b|generate\b|endgenerate\b|for\s*\(|initial\b|final\b"
    r"|package\b|endpackage\b|\.\w+\s*\()"
)
ASSERT_WORDS = re.compile(
    r"\b(assert|assume|cover|property|endproperty|sequence|endsequence|restrict)\b"
    r"|\$(past|stable|rose|fell|isunknown|onehot0?|countones|display|error|fatal|info|warning)"
    r"|\|->|\|=>|##"
)
RESET_IF = re.compile(r"\bif\s*\(\s*(!|~)\s*\w*rst\w*\s*\)")


# Seeded stream for shuf

def random_source(tag: str) -> str:
    handle, path = tempfile.mkstemp(prefix="mutant-seed-")
    with os.fdopen(handle, "wb") as stream:
        for counter in range(4096):
            stream.write(hashlib.sha256(f"{SEED}/{tag}/{counter}".encode()).digest())
    return path


def shuffled(items, tag):
    if not items:
        return []
    source = random_source(tag)
    try:
        result = subprocess.run(
            ["shuf", f"--random-source={source}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    finally:
        os.unlink(source)
    return [line for line in result.stdout.splitlines() if line]


# Text helpers

def code_part(line):
    return line.split("//", 1)[0]


def outside_brackets(text):
    """Mask for characters outside [...] and outside quoted strings."""
    mask = []
    depth = 0
    quoted = False
    for char in text:
        if char == '"':
            quoted = not quoted
        if char == "[" and not quoted:
            depth += 1
        mask.append(depth == 0 and not quoted)
        if char == "]" and not quoted and depth > 0:
            depth -= 1
    return mask


def assignment_operator(text):
    """Span of the statement's assignment operator at depth 0, or None."""
    depth = 0
    index = 0
    while index < len(text):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=":
            before = text[index - 1] if index > 0 else " "
            after = text[index + 1] if index + 1 < len(text) else " "
            if after == "=" or before in "=!>":
                index += 2 if after == "=" else 1
                continue
            if before == "<":
                return index - 1, index + 1
            return index, index + 1
        index += 1
    return None


def assignment_start(text):
    """Index just after the assignment operator, or 0 when there is none."""
    span = assignment_operator(text)
    return span[1] if span else 0


def find_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return start, index
    return None


def constant_condition(text):
    """True for an if whose condition names only parameters (a generate if)."""
    span = find_condition(text)
    if span is None:
        return False
    names = re.findall(r"(?<!['\w$])[A-Za-z_]\w*", text[span[0] + 1:span[1]])
    return all(name == name.upper() for name in names)


# Operators: each returns the new line or None

def op_invert_condition(line, context):
    text = code_part(line)
    span = find_condition(text)
    if span is None or RESET_IF.search(text):
        return None
    start, end = span
    inner = text[start + 1:end]
    return line[:start + 1] + "!(" + inner + ")" + line[end:]


def op_swap_eq_ne(line, context):
    text = code_part(line)
    match = re.search(r"==|!=", text)
    if not match or text[match.start():match.start() + 3] in ("===", "!=="):
        return None
    new = "!=" if match.group() == "==" else "=="
    return line[:match.start()] + new + line[match.end():]


def op_swap_lt_le(line, context):
    text = code_part(line)
    start = assignment_start(text)
    mask = outside_brackets(text)
    for match in re.finditer(r"<=|>=|<|>", text):
        index = match.start()
        if index < start or not mask[index]:
            continue
        before = text[index - 1] if index > 0 else " "
        after = text[match.end()] if match.end() < len(text) else " "
        if before in "<>-=|" or after in "<>":
            continue
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
        return line[:index] + swap + line[match.end():]
    return None


def op_swap_add_sub(line, context):
    text = code_part(line)
    mask = outside_brackets(text)
    start = assignment_start(text)
    if start == 0 and "if" not in text:
        return None
    for match in re.finditer(r"(?<=[\w\)\]'])\s*([+-])\s*(?=[\w\(\$'])", text):
        index = match.start(1)
        if index < start or not mask[index]:
            continue
        following = text[index + 1:index + 2]
        if following in (":", "+", "-", "="):
            continue
        swap = "-" if match.group(1) == "+" else "+"
        return line[:index] + swap + line[index + 1:]
    return None


def op_drop_term(line, context):
    text = code_part(line)
    match = re.search(r"\s*(&&|\|\|)\s*!?~?[\w\.]+(\[[^\]]*\])*(?=\s*[\);?]|\s*(&&|\|\|))", text)
    if not match:
        return None
    return line[:match.start()] + line[match.end():]


def op_stuck_reset(line, context):
    if not context.get("reset"):
        return None
    text = code_part(line)
    match = re.search(r"(<=|=)\s*('0|'1|1'b0|1'b1|'d0|0)\s*;", text)
    if not match:
        return None
    value = match.group(2)
    swap = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0", "'d0": "'1", "0": "'1"}[value]
    index = match.start(2)
    return line[:index] + swap + line[index + len(value):]


def op_off_by_one(line, context):
    text = code_part(line)
    mask = outside_brackets(text)
    start = assignment_start(text)
    for match in re.finditer(r"(\d+'[sS]?[dD])?(?<![\w'])(\d+)(?![\w'.])", text):
        index = match.start(2)
        if index < start or not mask[index]:
            continue
        value = int(match.group(2))
        prefix = match.group(1) or ""
        width = re.match(r"(\d+)'", prefix)
        if width and value + 1 >= (1 << int(width.group(1))):
            continue
        return line[:index] + str(value + 1) + line[match.end(2):]
    return None


def op_flip_bit(line, context):
    if context.get("reset"):
        return None
    text = code_part(line)
    match = re.search(r"1'b[01]", text)
    if not match or match.start() < assignment_start(text):
        return None
    swap = "1'b1" if match.group() == "1'b0" else "1'b0"
    return line[:match.start()] + swap + line[match.end():]


def op_swap_and_or(line, context):
    text = code_part(line)
    start = assignment_start(text)
    for match in re.finditer(r"(?<![&|])[&|](?![&|=])", text):
        if match.start() < start:
            continue
        swap = "|" if match.group() == "&" else "&"
        return line[:match.start()] + swap + line[match.end():]
    return None


OPERATOR_FUNCTIONS = {
    "invert_condition": op_invert_condition,
    "swap_eq_ne": op_swap_eq_ne,
    "swap_lt_le": op_swap_lt_le,
    "swap_add_sub": op_swap_add_sub,
    "drop_term": op_drop_term,
    "stuck_reset": op_stuck_reset,
    "off_by_one": op_off_by_one,
    "flip_bit": op_flip_bit,
    "swap_and_or": op_swap_and_or,
}


# Candidate lines of one file

def candidates(path: Path):
    lines = path.read_text().splitlines()
    head = "\n".join(lines[:5]).lower()
    if "generated" in head:
        return []
    result = []
    in_block_comment = False
    sim_only_depth = 0
    in_property = False
    depth = 0
    reset_depth = None
    reset_single = False
    for number, line in enumerate(lines, start=1):
        text = code_part(line)
        stripped = text.strip()
        if in_block_comment:
            if "*/" in line:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if re.match(r"`(ifndef\s+SYNTHESIS|ifdef\s+(FORMAL|SIMULATION|ASSERT\w*))", stripped):
            sim_only_depth += 1
            continue
        if sim_only_depth:
            if re.match(r"`if(n)?def", stripped):
                sim_only_depth += 1
            elif stripped.startswith("`endif"):
                sim_only_depth -= 1
            continue
        if re.search(r"\b(property|sequence)\b", stripped) and not stripped.startswith("end"):
            in_property = True
        if in_property:
            if re.search(r"\bend(property|sequence)\b", stripped) or stripped.endswith(");"):
                in_property = False
            continue

        in_reset = reset_depth is not None or reset_single
        opens = len(re.findall(r"\bbegin\b", text))
        closes = len(re.findall(r"\bend\b", text))
        if RESET_IF.search(text):
            if opens:
                reset_depth = depth
            else:
                reset_single = True
            depth += opens - closes
            continue
        depth += opens - closes
        if reset_single and stripped and not RESET_IF.search(text):
            reset_single = False if stripped.endswith(";") else reset_single
        if reset_depth is not None and depth <= reset_depth:
            reset_depth = None

        if not stripped or SKIP_LINE.match(line) or ASSERT_WORDS.search(text):
            continue
        if "\t" in line or constant_condition(text):
            continue
        if not re.search(r"(<=|=|\bif\b|\?)", text):
            continue
        context = {"reset": in_reset}
        cls = "control" if (in_reset or CONTROL_WORDS.search(text)) else "data"
        operators = [name for name in OPERATORS if OPERATOR_FUNCTIONS[name](line, context) not in (None, line)]
        if operators:
            result.append((number, line, cls, operators, context))
    return result


# Tables

def read_tsv(path):
    rows = []
    if not path.exists():
        return rows
    header = None
    for raw in path.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if header is None:
            header = fields
            continue
        rows.append(dict(zip(header, fields)))
    return rows


def write_table(rows):
    out = list(TABLE_HEADER)
    out.append("\t".join(COLUMNS))
    for row in rows:
        out.append("\t".join(str(row[column]) for column in COLUMNS))
    TABLE.write_text("\n".join(out) + "\n")


def unit_files(unit):
    """RTL files of a unit with the test that should catch a fault in each."""
    files = []
    for entry in unit["files"].split():
        pattern, _, test = entry.partition("@")
        matched = sorted(p for p in ROOT.glob(pattern) if p.is_file())
        files.extend((path, test or unit["test"]) for path in matched)
    return files


def draw(args):
    units = read_tsv(UNITS)
    rows = read_tsv(TABLE)
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    added = 0
    for unit in units:
        if args.unit and unit["unit"] not in args.unit:
            continue
        have = [row for row in rows if row["unit"] == unit["unit"]]
        share = int(unit["share"])
        if len(have) >= share:
            print(f"{unit['unit']}: {len(have)} rows, share complete")
            continue
        files = unit_files(unit)
        if not files:
            print(f"{unit['unit']}: no RTL yet, nothing drawn")
            continue
        # A unit that lost rows is topped up, never redrawn
        taken = {(row["file"], row["old"]) for row in rows}
        pool = {"control": [], "data": []}
        test_of = {}
        for path, test in files:
            relative = path.relative_to(ROOT).as_posix()
            test_of[relative] = test
            for number, line, cls, operators, context in candidates(path):
                if (relative, line) not in taken:
                    pool[cls].append((f"{relative}:{number}", line, operators, context))
        control_have = sum(1 for row in have if row["class"] == "control")
        wanted = {"control": max(0, int(unit["control"]) - control_have)}
        wanted["data"] = share - len(have) - wanted["control"]
        orders = {}
        keyed = {}
        for cls in ("control", "data"):
            keyed[cls] = {key: (line, operators, context) for key, line, operators, context in pool[cls]}
            orders[cls] = shuffled(sorted(keyed[cls]), f"{unit['unit']}/{cls}")
        for cls, other in (("control", "data"), ("data", "control")):
            short = wanted[cls] - len(orders[cls])
            if short > 0:
                print(f"{unit['unit']}: only {len(orders[cls])} {cls} lines, {short} taken as {other}")
                wanted[cls] -= short
                wanted[other] += short
        picked = []
        for cls in ("control", "data"):
            picked.extend((cls, key) + keyed[cls][key] for key in orders[cls][: wanted[cls]])
        for cls, key, line, operators, context in picked:
            relative, number = key.rsplit(":", 1)
            preferred = CONTROL_OPERATORS if cls == "control" else DATA_OPERATORS
            choices = [name for name in preferred if name in operators] or operators
            operator = shuffled(choices, key)[0]
            new = OPERATOR_FUNCTIONS[operator](line, context)
            rows.append(
                {
                    "id": f"M{next_id:02d}",
                    "unit": unit["unit"],
                    "class": cls,
                    "operator": operator,
                    "file": relative,
                    "line": number,
                    "old": line,
                    "new": new,
                    "test": test_of[relative],
                }
            )
            next_id += 1
            added += 1
    write_table(rows)
    print(f"{added} rows added, {len(rows)} in the table")
    return 0


# Applying and running

def locate(row, tree):
    path = tree / row["file"]
    if not path.exists():
        return None, None
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].rstrip("\n") == row["old"]:
        return path, number
    hits = [index + 1 for index, text in enumerate(lines) if text.rstrip("\n") == row["old"]]
    if len(hits) == 1:
        return path, hits[0]
    return path, None


def apply(row, tree):
    path, number = locate(row, tree)
    if number is None:
        return False
    lines = path.read_text().splitlines(keepends=True)
    ending = "\n" if lines[number - 1].endswith("\n") else ""
    lines[number - 1] = row["new"] + ending
    path.write_text("".join(lines))
    return True


def test_command(name):
    for raw in TESTS_LIST.read_text().splitlines():
        fields = raw.split()
        if not fields or raw.lstrip().startswith("#"):
            continue
        if fields[0] == name:
            limit = 600
            command = fields[2:]
            if command and command[0].isdigit():
                limit = int(command[0])
                command = command[1:]
            return " ".join(command), limit
    return None, None


def copy_tree(destination):
    for entry in ROOT.iterdir():
        if entry.name in (".git", "build"):
            continue
        target = destination / entry.name
        if entry.is_dir():
            shutil.copytree(entry, target, symlinks=True)
        else:
            shutil.copy2(entry, target)


def run_test(name, tree, log):
    """Outcome of one test on a mutated copy."""
    command, limit = test_command(name)
    if command is None:
        return "no test", f"{name} is not in the test list"
    environment = dict(os.environ, BUILD_DIR=str(tree / "build"))
    try:
        result = subprocess.run(
            command,
            shell=True,
            cwd=tree,
            env=environment,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            timeout=limit,
        )
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        log.write_text(output)
        return "timeout", f"{name}: wall clock over {limit} s, no kill"
    log.write_text(result.stdout)
    verdicts = re.findall(r"^\s*(PASS|FAIL)\b", result.stdout, flags=re.MULTILINE)
    if not verdicts:
        return "not run", f"{name}: no PASS or FAIL line, exit {result.returncode}, no kill"
    if result.returncode != 0 or "FAIL" in verdicts:
        return "killed", f"{name}: exit {result.returncode}, verdict {verdicts[-1]}"
    return "survived", f"{name} passed with the fault in place"


def run_one(row, work, log_dir):
    tree = work / row["id"]
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    copy_tree(tree)
    if not apply(row, tree):
        shutil.rmtree(tree, ignore_errors=True)
        return "line gone", "old text not found in the copy"
    outcomes = []
    for index, name in enumerate(row["test"].split("+")):
        outcome, detail = run_test(name, tree, log_dir / f"{row['id']}.{index}.log")
        outcomes.append((outcome, detail))
        if outcome == "killed":
            break
    shutil.rmtree(tree, ignore_errors=True)
    for wanted in ("killed", "survived"):
        for outcome, detail in outcomes:
            if outcome == wanted and (wanted == "killed" or all(o == "survived" for o, _ in outcomes)):
                return outcome, detail
    return outcomes[-1]


def run(args):
    units = {unit["unit"]: unit for unit in read_tsv(UNITS)}
    waived = {row["id"]: row["reason"] for row in read_tsv(WAIVERS)}
    rows = read_tsv(TABLE)
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    elif not args.all:
        rows = [row for row in rows if units.get(row["unit"], {}).get("ci") == "yes"]
    if not rows:
        print("no mutant selected")
        print("0 killed, 0 not killed")
        return 1
    work = Path(tempfile.mkdtemp(prefix="jsh-mutants-"))
    log_dir = Path(args.logs).resolve() if args.logs else work / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    killed = 0
    failed = 0
    for row in rows:
        outcome, detail = run_one(row, work, log_dir)
        note = ""
        if outcome == "killed":
            killed += 1
        elif outcome == "survived" and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
        else:
            failed += 1
        print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{outcome}\t{detail}{note}", flush=True)
    if not args.logs:
        shutil.rmtree(work, ignore_errors=True)
    print(f"{killed} killed, {len(rows) - killed} not killed")
    return 1 if failed else 0


def check(args):
    status = 0
    for row in read_tsv(TABLE):
        path, number = locate(row, ROOT)
        if number is None:
            print(f"{row['id']}: line gone in {row['file']}")
            status = 1
        elif number != int(row["line"]):
            print(f"{row['id']}: found at line {number} of {row['file']} (table says {row['line']})")
    print("table checked")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="draw the share of units not drawn yet")
    draw_parser.add_argument("unit", nargs="*")
    run_parser = sub.add_parser("run", help="apply each mutant to a copy and run its test")
    run_parser.add_argument("id", nargs="*")
    run_parser.add_argument("--all", action="store_true", help="also units not yet in CI")
    run_parser.add_argument("--logs", help="keep the test logs in this folder")
    sub.add_parser("check", help="check that every row still finds its line")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "check": check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
