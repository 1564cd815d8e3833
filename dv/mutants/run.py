#!/usr/bin/env python3
# ==============================================================================
# run.py
# Runs mutant table rows against their tests
# ==============================================================================
"""Apply each selected row of the mutant table to a copy of rtl/ and run its test.

A row is killed when its test fails, survived when it passes, "no build" when
the faulty RTL does not compile and "line gone" when the table's old text is no
longer at its line. Each test first runs once without a fault, and a test that
fails there stops the run, since it could not tell a kill from its own fault.
"""

import argparse
import csv
import os
import pathlib
import shutil
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/table.csv")
MAX_WAIVED = 2
TEST_TIMEOUT = 1200


def read_table(table):
    if not table.exists():
        sys.exit(f"run.py: FAIL, {table} does not exist (draw it with dv/mutants/draw.py)")
    with table.open(encoding="utf-8") as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows))


# ------------------------------------------------------------------------------
# Copies
# ------------------------------------------------------------------------------

def make_copy(root, folder, row=None):
    """A tree in folder with its own rtl/ and links to the rest of root."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for entry in root.iterdir():
        if entry.name in ("rtl", "build", ".git"):
            continue
        (folder / entry.name).symlink_to(entry.resolve())
    shutil.copytree(root / "rtl", folder / "rtl")
    if row is None:
        return True

    path = folder / row["file"]
    lines = path.read_text(encoding="utf-8").splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it: take the old text where it now stands,
        # provided it stands there once only
        places = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return False
        index = places[0]
    original = lines[index]
    indent = original[: len(original) - len(original.lstrip())]
    ending = "\n" if original.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines), encoding="utf-8")
    return True


def builds(folder, file):
    """The faulty file compiles with the package, its submodules found by -y."""
    top = pathlib.Path(file).stem
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-y", "rtl", "-y", "rtl/lib",
         "--top-module", top, "rtl/dbl_pkg.sv", file],
        cwd=folder, capture_output=True, text=True,
    )
    (folder / "build").mkdir(exist_ok=True)
    (folder / "build" / "mutant.build.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0


# ------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------

def run_test(folder, test, sim):
    """Return (passed, note) of one test in the tree at folder."""
    kind, _, name = test.partition(":")
    log = folder / "build" / "mutant.test.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    if kind == "unit" and name:
        target = f"build/test/unit/{name}/{sim}.result"
        command = ["make", "-s", "BUILD=build", target]
    elif kind == "top" and name:
        target = None
        command = ["python3", "dv/run_tests.py", "--sim", sim, "--only", name,
                   "--build-dir", "build/top"]
    else:
        return None, f"test '{test}' is not unit:NAME or top:NAME"

    try:
        # The copy keeps its own build folder, whatever the calling make was given
        env = {key: value for key, value in os.environ.items()
               if key not in ("MAKEFLAGS", "MAKEOVERRIDES", "MFLAGS")}
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                                timeout=TEST_TIMEOUT, env=env)
    except subprocess.TimeoutExpired:
        # A wall-clock time-out is no kill: only the testbench watchdog is
        return None, f"time-out after {TEST_TIMEOUT} s"
    log.write_text(result.stdout + result.stderr)

    if target is None:
        return result.returncode == 0, f"exit {result.returncode}"
    result_file = folder / target
    if result.returncode != 0 or not result_file.exists():
        return None, f"no result from make (exit {result.returncode}), see {log}"
    words = result_file.read_text().split(maxsplit=2)
    note = words[2].strip() if len(words) > 2 else ""
    if "no build" in note or "time-out" in note:
        return None, note
    return words[0] == "1" and words[1] == "0", note


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--unit")
    parser.add_argument("--id", type=int, action="append")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--build", type=pathlib.Path, default=pathlib.Path("build/mutants"))
    parser.add_argument("--sim", choices=["verilator", "other"], default="other",
                        help="simulator of the tests (default: the team simulator)")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    rows = read_table(args.table)
    waived_rows = [row for row in rows if row.get("waiver", "").strip()]
    if len(waived_rows) > MAX_WAIVED:
        sys.exit(f"run.py: FAIL, {len(waived_rows)} waived rows, at most {MAX_WAIVED} allowed")

    selected = [row for row in rows
                if (args.unit is None or row["unit"] == args.unit)
                and (args.id is None or int(row["id"]) in args.id)]
    if not selected:
        sys.exit(f"run.py: FAIL, no rows for unit {args.unit} in {args.table}")

    # Each test must pass without a fault
    for test in sorted({row["test"] for row in selected}):
        folder = args.build / ("baseline_" + (args.unit or "rows") + "_" + test.replace(":", "_"))
        make_copy(root, folder)
        passed, note = run_test(folder, test, args.sim)
        if not passed:
            sys.exit(f"run.py: FAIL, test '{test}' does not pass without a fault: {note}")
        print(f"baseline {test}: pass")

    counts = {"killed": 0, "survived": 0, "waived": 0, "no build": 0, "time-out": 0,
              "line gone": 0}
    for row in selected:
        folder = args.build / row["id"]
        place = f"{row['file']}:{row['line']}"
        if not make_copy(root, folder, row):
            verdict, note = "line gone", "old text not at its line"
        elif not builds(folder, row["file"]):
            verdict, note = "no build", f"see {folder}/build/mutant.build.log"
        else:
            passed, note = run_test(folder, row["test"], args.sim)
            if passed is None:
                verdict = "time-out" if note.startswith("time-out") else "no build"
            elif passed:
                verdict = "waived" if row.get("waiver", "").strip() else "survived"
                note = row.get("waiver", "").strip() or note
            else:
                verdict = "killed"
        counts[verdict] += 1
        print(f"mutant {row['id']:>3} {row['unit']:<10} {place:<32} {verdict}  {note}")

    print(", ".join(f"{count} {name}" for name, count in counts.items()))
    good = counts["killed"] + counts["waived"]
    bad = len(selected) - good
    print(f"{good} passed, {bad} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
