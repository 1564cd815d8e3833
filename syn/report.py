#!/usr/bin/env python3
# ==============================================================================
# report.py
# Sign-off figures of the unit layouts
# ==============================================================================
"""Read the layout reports of each unit and check them or tabulate them.

  report.py check UNIT_DIR
  report.py table --doc FILE UNIT_DIR..

A unit folder is build/pnr/NAME as make pnr leaves it. check fails on any
routing fault, DRC violation or negative slack. table writes the figures into
FILE between the comment lines ".. pnr-table-start" and ".. pnr-table-end".
Both fail on a missing report, a missing figure or a line they cannot read.
A unit that was routed but has no sign-off report, because extraction refused
the router's shorts, still gets a row with its DRC count, and table fails.
"""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
SIGNOFF_NAMES = [f"{kind} {corner}"
                 for corner in CORNERS
                 for kind in ("setup worst", "setup total", "hold worst", "hold total")]
SIGNOFF_NAMES += ["signal nets", "unrouted nets"]
TABLE_START = ".. pnr-table-start"
TABLE_END = ".. pnr-table-end"


class ReportError(Exception):
    pass


def flow_file(unit_dir, kind, name):
    unit = unit_dir.name
    path = unit_dir / kind / PLATFORM / unit / "base" / name
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path


def read_signoff(unit_dir):
    path = flow_file(unit_dir, "reports", "6_signoff.rpt")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = re.fullmatch(r"(\S.*?)\s+(-?\d+(?:\.\d+)?)", line.strip())
        if not match or match.group(1) not in SIGNOFF_NAMES:
            raise ReportError(f"{path}:{number}: cannot read '{line.strip()}'")
        figures[match.group(1)] = float(match.group(2))
    missing = [name for name in SIGNOFF_NAMES if name not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def read_metric(path, name):
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    if name not in metrics:
        raise ReportError(f"{path}: no {name}")
    return float(metrics[name])


# The router lists one violation per "violation type" line, each with one
# box and layer, and an empty report means none. Its count must agree with
# the router's metric.
def read_drc_layers(unit_dir):
    path = flow_file(unit_dir, "reports", "5_route_drc.rpt")
    text = path.read_text()
    listed = len(re.findall(r"^\s*violation type", text, re.MULTILINE))
    layers = re.findall(r"^\s*bbox = .* on Layer (\S+)\s*$", text, re.MULTILINE)
    if text.strip() and listed == 0:
        raise ReportError(f"{path}: no violation lines in a report that is not empty")
    if len(layers) != listed:
        raise ReportError(f"{path}: {listed} violations listed, {len(layers)} with a layer")
    metric = read_metric(flow_file(unit_dir, "logs", "5_2_route.json"),
                         "detailedroute__route__drc_errors")
    if metric != listed:
        raise ReportError(f"{path}: {listed} violations listed, {metric:.0f} counted")
    counts = {}
    for layer in layers:
        counts[layer] = counts.get(layer, 0) + 1
    return listed, counts


def read_drc(unit_dir):
    return read_drc_layers(unit_dir)[0]


def drc_text(unit_dir):
    listed, counts = read_drc_layers(unit_dir)
    by_layer = ", ".join(f"{layer} {count}" for layer, count in
                         sorted(counts.items(), key=lambda item: -item[1]))
    return f"{listed} DRC violations" + (f" ({by_layer})" if listed else "")


def read_cells(unit_dir):
    path = unit_dir / "syn" / "summary.rpt"
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    match = re.search(r"^cells\s+(\d+)\s*$", path.read_text(), re.MULTILINE)
    if not match:
        raise ReportError(f"{path}: no cell count")
    return int(match.group(1))


# The Makefile writes the commit of the RTL that a run started from
def read_commit(unit_dir):
    path = unit_dir / "rtl_commit"
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    commit = path.read_text().strip()
    if not re.fullmatch(r"[0-9a-f]{7,40}(-dirty)?", commit):
        raise ReportError(f"{path}: cannot read '{commit}'")
    return commit


def read_unit(unit_dir):
    figures = read_signoff(unit_dir)
    figures["commit"] = read_commit(unit_dir)
    final = flow_file(unit_dir, "logs", "6_report.json")
    figures["area"] = read_metric(final, "finish__design__instance__area")
    figures["utilization"] = 100 * read_metric(final, "finish__design__instance__utilization")
    figures["drc"] = read_drc(unit_dir)
    figures["cells"] = read_cells(unit_dir)
    return figures


def faults(figures):
    found = []
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures[f"{kind} worst {corner}"]
            if slack < 0:
                found.append(f"{kind} slack {slack:.2f} ps at {corner}")
    if figures["unrouted nets"]:
        found.append(f"{figures['unrouted nets']:.0f} unrouted nets")
    if figures["drc"]:
        found.append(f"{figures['drc']} DRC violations")
    return found


def check(unit_dir):
    unit_dir = Path(unit_dir)
    name = unit_dir.name
    try:
        figures = read_unit(unit_dir)
    except ReportError as error:
        try:
            routed = f", {drc_text(unit_dir)}"
        except ReportError:
            routed = ""
        print(f"pnr {name}: FAIL, {error}{routed}")
        return 1
    summary = ", ".join(
        f"{corner} setup {figures[f'setup worst {corner}']:.1f} "
        f"hold {figures[f'hold worst {corner}']:.1f}" for corner in CORNERS)
    found = faults(figures)
    if found:
        print(f"pnr {name}: FAIL, {'; '.join(found)} ({summary})")
        return 1
    print(f"pnr {name}: pass, {summary}, {figures['drc']} DRC, "
          f"{figures['unrouted nets']:.0f} unrouted")
    return 0


def table_rows(unit_dirs):
    header = ["Unit", "RTL", "Cells", "Area (um2)", "Util. (%)",
              "Setup WC", "TNS WC", "Setup BC", "TNS BC",
              "Hold", "DRC", "Unrouted", "Result"]
    rows = [header]
    errors = []
    for unit_dir in unit_dirs:
        try:
            figures = read_unit(Path(unit_dir))
        except ReportError as error:
            rows.append(routed_row(Path(unit_dir), len(header)))
            errors.append(str(error))
            continue
        hold = min(figures[f"hold worst {corner}"] for corner in CORNERS)
        rows.append([
            f"``{Path(unit_dir).name}``",
            f"``{figures['commit']}``",
            f"{figures['cells']:,}",
            f"{figures['area']:,.0f}",
            f"{figures['utilization']:.1f}",
            f"{figures['setup worst WC']:.1f}",
            f"{figures['setup total WC']:.1f}",
            f"{figures['setup worst BC']:.1f}",
            f"{figures['setup total BC']:.1f}",
            f"{hold:.1f}",
            f"{figures['drc']}",
            f"{figures['unrouted nets']:.0f}",
            "missed" if faults(figures) else "met",
        ])
    return rows, errors


# Row of a unit that was routed but has no sign-off report. Any further
# missing report is raised.
def routed_row(unit_dir, width):
    row = [f"``{unit_dir.name}``", f"``{read_commit(unit_dir)}``",
           f"{read_cells(unit_dir):,}"]
    row += ["none"] * (width - len(row) - 3)
    row += [f"{read_drc(unit_dir)}", "none", "missed"]
    return row


def format_table(rows):
    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(cell.ljust(width) for cell, width in zip(rows[0], widths)).rstrip(), rule]
    for row in rows[1:]:
        lines.append("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return lines


def table(doc, unit_dirs):
    try:
        rows, errors = table_rows(unit_dirs)
    except ReportError as error:
        print(f"pnr report: FAIL, {error}")
        return 1
    path = Path(doc)
    lines = path.read_text().splitlines()
    if lines.count(TABLE_START) != 1 or lines.count(TABLE_END) != 1:
        print(f"pnr report: FAIL, {doc} needs one '{TABLE_START}' and one '{TABLE_END}' line")
        return 1
    start = lines.index(TABLE_START)
    end = lines.index(TABLE_END)
    if end < start:
        print(f"pnr report: FAIL, '{TABLE_END}' comes before '{TABLE_START}' in {doc}")
        return 1
    lines[start + 1:end] = [""] + format_table(rows) + [""]
    path.write_text("\n".join(lines) + "\n")
    for line in format_table(rows):
        print(line)
    for error in errors:
        print(f"pnr report: FAIL, {error}")
    return 1 if errors else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    check_parser = commands.add_parser("check")
    check_parser.add_argument("unit_dir")
    table_parser = commands.add_parser("table")
    table_parser.add_argument("--doc", required=True)
    table_parser.add_argument("unit_dirs", nargs="+")
    args = parser.parse_args()
    if args.command == "check":
        return check(args.unit_dir)
    return table(args.doc, args.unit_dirs)


if __name__ == "__main__":
    sys.exit(main())
