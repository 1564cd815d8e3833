#!/usr/bin/env python3
# =============================================================================
# run_tests.py
# Builds the slice testbench and runs the test list
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TB_FLIST = "dv/tb/dbl_tb.f"
COVERAGE_FLIST = "dv/coverage/cover.f"
COVERAGE_BUILD = ["--coverage-line", "--coverage-user"]
CONFIGS = {
    "full":   "rtl/dbl_full.f",
    "layout": "rtl/dbl_layout.f",
    "formal": "rtl/dbl_formal.f",
    "layout_macro": "dv/macros/dbl_layout_macro.f",
}

# -----------------------------------------------------------------------------
# Lists
# -----------------------------------------------------------------------------


def read_tests(path):
    tests = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 3 or words[2] not in CONFIGS:
                sys.exit(f"{path}:{number}: expected 'name seed config [plusargs]'")
            tests.append({
                "name": words[0],
                "seed": int(words[1]),
                "config": words[2],
                "plusargs": words[3:],
            })
    return tests


def read_known(path):
    known = {}
    if not path:
        return known
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 2)
            parts = words[0].split("/")
            if (len(words) < 3 or len(parts) != 3 or parts[1] not in CONFIGS
                    or not parts[2].isdigit()):
                sys.exit(f"{path}:{number}: expected 'name/build/seed figure reason'")
            known.setdefault(words[0], {})[words[1]] = words[2]
    return known


def test_label(test):
    return f"{test['name']}/{test['config']}/{test['seed']}"

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------


def verilator_build(config, build_dir, jobs, coverage):
    out = os.path.join(build_dir, "verilator", config)
    os.makedirs(out, exist_ok=True)
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-j", str(jobs),
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--timescale", "1ns/1ps", "--x-initial", "unique", "-O2",
        "-y", "rtl", "-y", "rtl/lib",
        "-f", CONFIGS[config], "-f", TB_FLIST,
        "--top-module", "dbl_tb", "-Mdir", out, "-o", "Vdbl_tb",
    ]
    if coverage:
        cmd += COVERAGE_BUILD + ["-f", COVERAGE_FLIST]
    log = os.path.join(out, "build.log")
    with open(log, "w") as f:
        result = subprocess.run(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT)
    binary = os.path.join(out, "Vdbl_tb")
    if result.returncode != 0 or not os.path.exists(binary):
        return None, log
    return binary, log


def combined_flist(config, build_dir):
    out = os.path.join(build_dir, "other")
    os.makedirs(out, exist_ok=True)
    path = os.path.join(out, f"{config}.f")
    with open(path, "w") as f:
        f.write("-y rtl\n-y rtl/lib\n+libext+.sv\n")
        for source in (CONFIGS[config], TB_FLIST):
            with open(os.path.join(ROOT, source)) as src:
                f.write(src.read().rstrip("\n") + "\n")
    return path

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------


FIGURE_LINE = re.compile(r"^FIGURE (\S+) value (\S+) limit (\S+) (met|missed): (.*)$")
SIM_ERROR = re.compile(r"^(ERROR|FATAL)\b|%(Error|Fatal)|: error: ")
SIM_STOP = re.compile(r"%Error: .*Verilog \$stop$")
TEST_END = re.compile(r"(%Fatal|^FATAL).*: (test failed|cycle watchdog)$")


def read_output(returncode, output, timed_out):
    """Failing checks and figure lines of one run. Each check is a pair of the
    missed figure's name (None for any other failure) and its line."""
    checks = []
    figures = []
    closing = None
    end_seen = False
    after_end = False
    for line in output.splitlines():
        line = line.rstrip()
        if after_end and SIM_STOP.search(line):
            after_end = False
            continue
        after_end = False
        if line.startswith("FIGURE"):
            match = FIGURE_LINE.match(line)
            if not match:
                checks.append((None, f"unparsed figure line: {line}"))
                continue
            figures.append(match.group(1))
            if match.group(4) == "missed":
                checks.append((match.group(1), line))
        elif line.startswith(("TEST PASSED", "TEST FAILED")):
            closing = line
            if "watchdog" in line:
                checks.append((None, line))
        elif closing and closing.startswith("TEST FAILED") and not end_seen \
                and TEST_END.search(line):
            end_seen = True
            after_end = True
        elif SIM_ERROR.search(line):
            checks.append((None, line))
    if timed_out:
        checks.append((None, "wall-clock time-out"))
    elif closing is None:
        checks.append((None, f"no pass or fail line (exit code {returncode})"))
    elif closing.startswith("TEST PASSED") and returncode != 0:
        checks.append((None, f"exit code {returncode} after the pass line"))
    elif closing.startswith("TEST FAILED") and not checks:
        checks.append((None, f"no failing check printed: {closing}"))
    return checks, figures


def judge(test, output_checks, figures, known):
    """PASS, KNOWN or FAIL, with a short reason. A listed run is known only
    when each failing check is a missed figure listed for it, and each listed
    figure printed its line."""
    listed = known.get(test_label(test), {})
    missing = [name for name in listed if name not in figures]
    if missing:
        return "FAIL", "no line for listed figure " + ", ".join(missing)
    if not output_checks:
        if listed:
            return "PASS", "listed figures met: " + ", ".join(listed)
        return "PASS", ""
    unlisted = [line for name, line in output_checks if name not in listed]
    if unlisted:
        return "FAIL", unlisted[0][:160]
    return "KNOWN", "figures missed: " + ", ".join(
        dict.fromkeys(name for name, _ in output_checks))


def run_one(test, args, binaries, flists):
    label = test_label(test)
    log = os.path.join(args.build_dir, "logs", label.replace("/", "_") + ".log")
    plusargs = [f"+TEST={test['name']}", f"+SEED={test['seed']}"] + test["plusargs"]
    if args.sim == "verilator":
        binary = binaries.get(test["config"])
        if binary is None:
            return test, [(None, "build failed")], [], []
        cmd = [binary] + plusargs + [
            f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+2",
            "+verilator+error+limit+100",
        ]
        if args.coverage:
            data = os.path.join(args.build_dir, "coverage", label.replace("/", "_") + ".dat")
            cmd.append(f"+verilator+coverage+file+{data}")
    else:
        template = os.environ["SIM_OTHER_CMD"]
        cmd = shlex.split(template.format(
            flist=flists[test["config"]], seed=test["seed"], top="dbl_tb",
            plusargs=" ".join(plusargs)))
    start = time.time()
    timed_out = False
    try:
        result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=args.timeout)
        output = result.stdout
        returncode = result.returncode
    except subprocess.TimeoutExpired as exc:
        output = exc.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        returncode = -1
        timed_out = True
    with open(log, "w") as f:
        f.write(" ".join(shlex.quote(c) for c in cmd) + "\n")
        f.write(output)
        f.write(f"\nwall time {time.time() - start:.1f} s\n")
    checks, figures = read_output(returncode, output, timed_out)
    metrics = re.findall(r"^(?:METRIC|FIGURE) .*$", output, re.M)
    return test, checks, figures, metrics


def main():
    parser = argparse.ArgumentParser(description="Run the slice tests")
    parser.add_argument("--sim", choices=["verilator", "other"], default="verilator")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "verif"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--tests", default=os.path.join(ROOT, "dv", "tests", "tests.list"))
    parser.add_argument("--list-known-issues", default=None)
    parser.add_argument("--only", action="append", default=[],
                        help="run only tests with this name (repeatable)")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    parser.add_argument("--coverage", action="store_true",
                        help="line and cover-point coverage, one .dat file per run (Verilator)")
    args = parser.parse_args()
    args.build_dir = os.path.abspath(args.build_dir)
    os.makedirs(os.path.join(args.build_dir, "logs"), exist_ok=True)
    if args.coverage:
        if args.sim != "verilator":
            sys.exit("--coverage needs --sim verilator")
        os.makedirs(os.path.join(args.build_dir, "coverage"), exist_ok=True)

    tests = read_tests(args.tests)
    if args.only:
        tests = [t for t in tests if t["name"] in args.only]
    known = read_known(args.list_known_issues)
    configs = sorted({t["config"] for t in tests})

    binaries = {}
    flists = {}
    if args.sim == "verilator":
        # Builds share the machine; each may use every job slot while the others link
        per_build = max(1, args.jobs)
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(configs) or 1) as pool:
            futures = {c: pool.submit(verilator_build, c, args.build_dir, per_build,
                                      args.coverage)
                       for c in configs}
            for config, future in futures.items():
                binary, log = future.result()
                if binary is None:
                    print(f"build of {config} failed, see {log}", flush=True)
                binaries[config] = binary
    else:
        if not os.environ.get("SIM_OTHER_CMD"):
            print("SIM_OTHER_CMD is not set")
            print("0 passed, 1 failed")
            return 1
        for config in configs:
            flists[config] = combined_flist(config, args.build_dir)

    passed = failed = known_count = 0
    metrics = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, args, binaries, flists) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            test, checks, figures, found = future.result()
            label = test_label(test)
            metrics += [f"{m} ({label})" for m in found]
            state, reason = judge(test, checks, figures, known)
            if state == "PASS":
                passed += 1
            elif state == "KNOWN":
                known_count += 1
            else:
                failed += 1
            lines = [f"{state} {label}" + (f" ({reason})" if reason else "")]
            lines += [f"  {line}" for _, line in checks]
            print("\n".join(lines), flush=True)

    for line in metrics:
        print(line)
    if args.list_known_issues:
        print(f"{known_count} known issues")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed + known_count > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
