#!/usr/bin/env python3
# ==============================================================================
# draw.py
# Draws one-line RTL faults into the mutant table
# ==============================================================================
"""Draw RTL lines with shuf and give each one fault from a fixed operator list.

Half of the rows come from control logic and half from the other logic lines
of always blocks and continuous assignments. Rows already in the table keep
their place, and new rows are appended with the next free ids.
"""

import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

TABLE = pathlib.Path("dv/mutants/table.csv")
COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "test", "waiver"]
HEADER = """\
# ==============================================================================
# table.csv
# Deliberate one-line RTL faults for testing the tests
# ==============================================================================
# Every row is a fault planted on purpose in a copy of the RTL. None of them is
# a bug of the design. run.py applies one row at a time and runs its test.
"""

CONTROL_NAME = re.compile(
    r"(state|valid|ready|busy|lock|count|cnt|ptr|full|empty|grant|sel|stall|"
    r"hold|pend|credit|done|start|enable|_en\b|_en_|ack|fire|kill|flush|idle|"
    r"last|head|tail|_we\b)",
    re.IGNORECASE,
)
SKIP_LINE = re.compile(
    r"^\s*for\b|\bi_rst_n\b|\$(display|error|fatal|warning|info|finish)\b|"
    r"\b(assert|assume|cover|property|endproperty|sequence)\b"
)
BLOCK_START = re.compile(r"^\s*(always_ff|always_comb|always_latch|always)\b")
ASSIGN_START = re.compile(r"^\s*assign\b")


# ------------------------------------------------------------------------------
# Operators
# ------------------------------------------------------------------------------

def outside_brackets(code, position):
    """True where position is not inside [...] of the code."""
    return code[:position].count("[") == code[:position].count("]")


def paren_depth(code, position):
    return code[:position].count("(") - code[:position].count(")")


def regex_operator(pattern, replacement, where=None):
    compiled = re.compile(pattern)

    def apply(code):
        for match in compiled.finditer(code):
            if not outside_brackets(code, match.start()):
                continue
            if where is not None and not where(code, match):
                continue
            new = code[: match.start()] + match.expand(replacement) + code[match.end():]
            return new
        return None

    return apply


def negate_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end()
    depth = 1
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                condition = code[start:index]
                return code[:start] + "!(" + condition + ")" + code[index:]
    return None


# Fixed list, in this order
OPERATORS = [
    ("eq_to_ne", regex_operator(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", regex_operator(r"!=(?!=)", "==")),
    ("land_to_lor", regex_operator(r"&&", "||")),
    ("lor_to_land", regex_operator(r"\|\|", "&&")),
    ("and_to_or", regex_operator(r"(?<=[\w)\]}]) & (?=[\w(~!{'])", " | ")),
    ("or_to_and", regex_operator(r"(?<=[\w)\]}]) \| (?=[\w(~!{'])", " & ")),
    ("plus1_to_minus1", regex_operator(r"\+(\s*(\d*'[bdh])?1)\b", r"-\1")),
    ("minus1_to_plus1", regex_operator(r"(?<![-:])-(\s*(\d*'[bdh])?1)\b", r"+\1")),
    ("lt_to_le", regex_operator(r"(?<![<=!])<(?![<=])", "<=")),
    ("le_to_lt", regex_operator(r"<=", "<", lambda code, m: paren_depth(code, m.start()) > 0)),
    ("gt_to_ge", regex_operator(r"(?<![-=>])>(?![>=])", ">=")),
    ("ge_to_gt", regex_operator(r"(?<![>=])>=", ">")),
    ("bit0_to_1", regex_operator(r"1'b0", "1'b1")),
    ("bit1_to_0", regex_operator(r"1'b1", "1'b0")),
    ("fill0_to_1", regex_operator(r"(?<![\w'])'0\b", "'1")),
    ("fill1_to_0", regex_operator(r"(?<![\w'])'1\b", "'0")),
    ("negate_if", negate_condition),
]


# ------------------------------------------------------------------------------
# Candidate lines
# ------------------------------------------------------------------------------

def strip_comment(text):
    return text.split("//", 1)[0]


def logic_lines(path):
    """Yield (line number, text) of lines in always blocks and assignments."""
    lines = path.read_text(encoding="utf-8").splitlines()
    inside = None
    depth = 0
    branches = []
    for number, text in enumerate(lines, start=1):
        code = strip_comment(text)
        stripped = code.strip()

        # Simulation-only branches of SYNTHESIS conditionals
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                branches.append((name == "SYNTHESIS") and (word == "ifndef"))
                if name != "SYNTHESIS":
                    branches[-1] = None
            elif word in ("else", "elsif") and branches and branches[-1] is not None:
                branches[-1] = not branches[-1]
            elif word == "endif" and branches:
                branches.pop()
            continue
        if any(branches):
            continue

        if inside is None:
            if BLOCK_START.match(code):
                inside = "block"
                depth = 0
            elif ASSIGN_START.match(code):
                inside = "assign"
            else:
                continue

        words = re.findall(r"\b(begin|end|fork|join)\b", code)
        depth += sum(1 if word in ("begin", "fork") else -1 for word in words)
        yield number, text

        if inside == "assign" and ";" in code:
            inside = None
        elif inside == "block" and depth <= 0 and (";" in code or re.search(r"\bend\b", code)):
            inside = None


def is_control(code):
    stripped = code.strip()
    if re.match(r"(end\s+)?(else\s+)?(if|case|unique|priority)\b", stripped):
        return True
    if "?" in code:
        return True
    target = re.split(r"<=|(?<![=!<>])=(?!=)", code, maxsplit=1)[0]
    return bool(CONTROL_NAME.search(target))


def candidates(files):
    control, other = [], []
    for path in files:
        for number, text in logic_lines(path):
            code = strip_comment(text)
            if SKIP_LINE.search(code) or not code.strip():
                continue
            faults = [(name, apply(code)) for name, apply in OPERATORS]
            faults = [(name, new) for name, new in faults if new is not None]
            if not faults:
                continue
            entry = (str(path), number)
            (control if is_control(code) else other).append(entry)
    return control, other


def pick_fault(path, number):
    text = pathlib.Path(path).read_text(encoding="utf-8").splitlines()[number - 1]
    code = strip_comment(text)
    comment = text[len(code):]
    faults = []
    for name, apply in OPERATORS:
        new = apply(code)
        if new is not None:
            faults.append((name, new + comment))
    # The line number picks among the operators that apply, in list order
    name, new = faults[number % len(faults)]
    return name, text.strip(), new.strip()


# ------------------------------------------------------------------------------
# Draw
# ------------------------------------------------------------------------------

def shuf(entries, count, source):
    if count <= 0 or not entries:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as handle:
        handle.write("".join(f"{path}:{line}\n" for path, line in entries))
        handle.flush()
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}", handle.name],
            check=True, capture_output=True, text=True,
        )
    drawn = []
    for item in result.stdout.split():
        path, line = item.rsplit(":", 1)
        drawn.append((path, int(line)))
    return drawn


def read_table(table):
    """Rows of the table and the lines that tell of earlier draws."""
    if not table.exists():
        return [], []
    with table.open(encoding="utf-8") as handle:
        lines = handle.readlines()
    draws = [line for line in lines if line.startswith("# Drawn with")]
    rows = [line for line in lines if not line.startswith("#")]
    return list(csv.DictReader(rows)), draws


def unit_of(path):
    return pathlib.Path(path).stem.removeprefix("dbl_")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--random-source", default="dv/mutants/draw.py")
    parser.add_argument("--files", nargs="*")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    args = parser.parse_args()

    files = args.files or sorted(
        path for path in list(pathlib.Path("rtl").glob("dbl_*.sv"))
        + list(pathlib.Path("rtl/lib").glob("dbl_*.sv"))
        if path.name != "dbl_pkg.sv"
    )
    files = [pathlib.Path(path) for path in files]

    rows, draws = read_table(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    control, other = candidates(files)
    control = [entry for entry in control if entry not in taken]
    other = [entry for entry in other if entry not in taken]

    control_count = (args.count + 1) // 2
    drawn = shuf(control, control_count, args.random_source)
    drawn += shuf(other, args.count - len(drawn), args.random_source)
    if len(drawn) < args.count:
        sys.exit(f"draw.py: only {len(drawn)} of {args.count} lines could be drawn")

    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for path, line in drawn:
        operator, old, new = pick_fault(path, line)
        unit = unit_of(path)
        test = f"unit:{unit}" if pathlib.Path(f"dv/unit/{unit}").is_dir() else ""
        rows.append({
            "id": next_id, "unit": unit, "file": path, "line": line,
            "operator": operator, "old": old, "new": new, "test": test, "waiver": "",
        })
        next_id += 1

    digest = hashlib.sha256(pathlib.Path(args.random_source).read_bytes()).hexdigest()
    draws.append(f"# Drawn with shuf --random-source={args.random_source} "
                 f"(sha256 {digest[:16]}), {len(drawn)} rows.\n")
    with args.table.open("w", encoding="utf-8", newline="") as handle:
        handle.write(HEADER)
        handle.writelines(draws)
        handle.write("# A row without a test must be given one before it runs.\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} rows added, {len(rows)} in {args.table}")


if __name__ == "__main__":
    main()
