#!/usr/bin/env python3
# ==============================================================================
# eqcheck_run.py
# One equivalence proof of a netlist against its RTL
# ==============================================================================

import argparse
import os
import shutil
import subprocess
import sys
import time

# ------------------------------------------------------------------------------
# Arguments
# ------------------------------------------------------------------------------

parser = argparse.ArgumentParser(description="Prove a netlist equal to its RTL with eqcheck")
parser.add_argument("--name", required=True, help="label of the proof")
parser.add_argument("--work", required=True, help="folder of the run")
parser.add_argument("--top", required=True, help="module of the RTL and the netlist")
parser.add_argument("--netlist-top", help="module of the netlist, if it differs")
parser.add_argument("--rtl-list", help="file list of the RTL")
parser.add_argument("--golden-netlist", help="a netlist to prove against, in place of the RTL")
parser.add_argument("--netlist", required=True)
parser.add_argument("--stages", help="stage folder of the synthesis that made the netlist")
parser.add_argument("--lib", action="append", default=[], help="Liberty file, cells before macros")
parser.add_argument("--clock", default="i_clk")
parser.add_argument("--ignore-cell", action="append", default=[],
                    help="cells without function, such as taps and fillers")
parser.add_argument("--budget", type=int, default=1800, help="wall budget in seconds")
parser.add_argument("--threads", type=int, default=2)
args = parser.parse_args()

# eqcheck refuses a path through a symbolic link and inputs in its working
# folder, so the run uses the resolved folder and keeps inputs one level down.
work = os.path.realpath(args.work)
inputs = os.path.join(work, "in")
shutil.rmtree(work, ignore_errors=True)
os.makedirs(inputs)
root = os.path.realpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))


def verdict(status, text):
    line = f"eqcheck {args.name}: {text}"
    print(line, flush=True)
    with open(os.path.join(work, "verdict.txt"), "w") as f:
        f.write(line + "\n")
    sys.exit(status)


if not args.rtl_list and not args.golden_netlist:
    verdict(1, "FAIL, neither an RTL list nor a golden netlist")
golden_path = args.golden_netlist or args.rtl_list
for path in [args.netlist, golden_path] + args.lib:
    if not os.path.isfile(path):
        verdict(1, f"FAIL, missing input {path}")
if args.stages and not os.path.isdir(args.stages):
    verdict(1, f"FAIL, missing stage folder {args.stages}")

# ------------------------------------------------------------------------------
# Reference
# ------------------------------------------------------------------------------

# Findings of the reference that leave a value of the RTL open
OPEN_KINDS = ("x", "z", "undriven", "full_case", "parallel_case")


def write_reference():
    ref = os.path.join(inputs, "ref.v")
    ref_cmd = ["gatesyn", "ref", "--top", args.top, "-o", ref,
               "--findings", os.path.join(inputs, "ref.findings"), "--threads", str(args.threads)]
    for lib in args.lib:
        ref_cmd += ["--lib", os.path.realpath(lib)]
    ref_cmd += ["-f", os.path.realpath(args.rtl_list)]
    with open(os.path.join(work, "ref.log"), "w") as log:
        rc = subprocess.run(ref_cmd, cwd=root, stdout=log, stderr=subprocess.STDOUT).returncode
    if rc != 0 or not os.path.isfile(ref):
        verdict(1, f"FAIL, no reference (exit {rc}), see {work}/ref.log")

    with open(os.path.join(inputs, "ref.findings")) as f:
        findings = [line.rstrip("\n") for line in f]
    kinds = {line.split(" ", 1)[0] for line in findings}
    if "stop" in kinds:
        verdict(1, f"FAIL, the reference was stopped, see {inputs}/ref.findings")
    return [line for line in findings if line.split(" ", 1)[0] in OPEN_KINDS]


# ------------------------------------------------------------------------------
# Job
# ------------------------------------------------------------------------------

# A netlist as golden is read through the cell libraries, as the candidate is.
open_values = []
if args.golden_netlist:
    shutil.copyfile(args.golden_netlist, os.path.join(inputs, "golden.v"))
    golden = ["in/golden.v"]
    candidate = ["in/net.v"]
else:
    open_values = write_reference()
    golden = ["in/ref.v", "in/ref.v.boxes"]
    candidate = ["in/net.v", "in/ref.v.boxes"]
shutil.copyfile(args.netlist, os.path.join(inputs, "net.v"))
if args.stages:
    shutil.copytree(args.stages, os.path.join(inputs, "stages"))


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


job = [
    "input_paths:",
    f"  - {quoted(golden)}",
    f"  - {quoted(candidate)}",
    f"verilog_design1_top: '{args.top}'",
    f"verilog_design2_top: '{args.netlist_top or args.top}'",
    f"liberty_files: {quoted(os.path.realpath(lib) for lib in args.lib)}",
    "mode: replace",
    f"clock: ['{args.clock}']",
    f"budget_wall_s: {args.budget}",
    f"threads: {args.threads}",
    "report_json: 'report.json'",
    "log_file: 'eqcheck.log'",
]
if not args.golden_netlist:
    job.append("coarse_cells: true")

# An x of the reference (a read past the end of the 40 miss-entry arrays, a
# case without a default) is taken as a don't care. Under golden_x: free the
# netlist has to agree with every value of that x, and the slice proof ends
# without an answer.
if open_values:
    job.append("golden_x: dont_care")
    with open(os.path.join(work, "open_values.txt"), "w") as f:
        f.write("\n".join(open_values) + "\n")
else:
    job.append("golden_x: free")
if args.stages:
    job.append("hints: ['in/stages']")
if args.ignore_cell:
    job.append(f"ignored_cells: {quoted(args.ignore_cell)}")
with open(os.path.join(work, "job.yaml"), "w") as f:
    f.write("\n".join(job) + "\n")

# ------------------------------------------------------------------------------
# Proof
# ------------------------------------------------------------------------------

# Only exit 0 is a pass. A time-out of the wrapper around the budget counts
# as no answer.
start = time.time()
try:
    with open(os.path.join(work, "run.log"), "w") as log:
        rc = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work, stdout=log,
                            stderr=subprocess.STDOUT, timeout=args.budget + 300).returncode
except subprocess.TimeoutExpired:
    rc = 124
elapsed = time.time() - start
meaning = {0: "equivalent", 1: "not equivalent", 2: "no answer", 3: "netlist refused",
           4: "job, library or reference refused", 5: "could not run", 124: "time-out"}
text = meaning.get(rc, "unexpected exit")
note = ""
if open_values:
    count = len(open_values)
    note = f", x of the RTL as don't care ({count} finding{'s' if count > 1 else ''} in open_values.txt)"
if rc == 0:
    verdict(0, f"pass, {text} in {elapsed:.0f} s{note}, see {work}/run.log")
verdict(1, f"FAIL, {text} (exit {rc}) after {elapsed:.0f} s, see {work}/run.log")
