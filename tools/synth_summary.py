#!/usr/bin/env python3
"""Checks the reports of one gatesyn run and writes its summary.

Every section must be present and readable, or the run fails. A missed clock
does not fail the run, but it is printed and stands in the summary.
"""

import re
import sys
from pathlib import Path

MACRO_CELL = "fakeregfile_128x64"
PATHS_SHOWN = 5


class ReportError(Exception):
    pass


def read(out_dir, name):
    path = out_dir / name
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{name} is missing or empty")
    return path.read_text()


def number(text, pattern, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no {name} found")
    try:
        return float(match.group(1))
    except ValueError as error:
        raise ReportError(f"{name} is not a number: {match.group(1)}") from error


def parse_paths(text, name, need_slack=True):
    """Endpoint, startpoint and slack of each path of a full path report."""
    paths = []
    for block in re.split(r"\n\s*\n", text.strip()):
        endpoint = re.search(r"^Endpoint ([^,\s]+)", block, re.MULTILINE)
        startpoint = re.search(r"^Startpoint ([^,\s]+)", block, re.MULTILINE)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((met|violated)\)", block, re.MULTILINE)
        if not (endpoint and startpoint):
            continue
        if need_slack and not slack:
            raise ReportError(f"{name}: a path to {endpoint.group(1)} has no slack")
        paths.append({
            "endpoint": endpoint.group(1),
            "startpoint": startpoint.group(1),
            "slack": float(slack.group(1)) if slack else None,
        })
    if not paths:
        raise ReportError(f"{name} holds no path")
    return paths


def parse_counts(text):
    counts = {}
    for line in text.splitlines():
        fields = line.split()
        if len(fields) == 2:
            counts[fields[0]] = fields[1]
    wanted = ("cells", "macros", "registers", "clocks", "worst_slack", "total_negative_slack")
    for key in wanted:
        if key not in counts:
            raise ReportError(f"counts.txt has no {key}")
    try:
        return {key: float(counts[key]) for key in wanted}
    except ValueError as error:
        raise ReportError(f"counts.txt: {error}") from error


def parse_cells(text):
    total = number(text, r"^\s*(\d+)\s+[\d.]+\s+cells\s*$", "cell total")
    macros = 0
    for line in text.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == MACRO_CELL:
            macros += int(fields[0])
    area = number(text, r"^\s*\d+\s+([\d.]+)\s+cells\s*$", "cell area")
    return int(total), macros, area


def parse_estimate(log):
    """Slack of the layout estimate, and whether the clock was out of reach."""
    match = re.search(r"clock of (\d+) ps is (met with|missed by) (-?\d+) ps", log)
    if not match:
        raise ReportError("the log has no timing estimate")
    slack = float(match.group(3))
    if match.group(2) == "missed by":
        slack = -slack
    out_of_reach = "[FLOW-042]" in log
    headroom = re.search(r"a build for speed would have some (\d+) ps to spare", log)
    return float(match.group(1)), slack, out_of_reach, headroom.group(1) if headroom else "none"


def summarize(top, out_dir):
    log = read(out_dir, "synth.log")
    read(out_dir, f"{top}.v")
    constraint_faults = re.findall(r"^(?:Warning|ERROR): \[SDC-\d+\].*$", log, re.MULTILINE)
    if constraint_faults:
        raise ReportError("a constraint was not applied: " + constraint_faults[0])
    counts = parse_counts(read(out_dir, "counts.txt"))
    wns = number(read(out_dir, "wns.rpt"), r"^wns\s+(-?[\d.]+)", "worst negative slack")
    tns = number(read(out_dir, "tns.rpt"), r"^tns\s+(-?[\d.]+)", "total negative slack")
    paths = parse_paths(read(out_dir, "paths.rpt"), "paths.rpt")
    reg_paths = parse_paths(read(out_dir, "paths_reg2reg.rpt"), "paths_reg2reg.rpt")
    endpoints = read(out_dir, "endpoints.rpt")
    cells, macros, area = parse_cells(read(out_dir, "cells.rpt"))
    period, estimate_slack, out_of_reach, headroom = parse_estimate(log)

    if counts["clocks"] < 1:
        raise ReportError("no clock was created")
    if counts["worst_slack"] >= 1e29:
        raise ReportError("no path is timed, so the clock reaches no register")
    if int(counts["cells"]) != cells:
        raise ReportError(f"cell counts differ: {int(counts['cells'])} and {cells}")
    if int(counts["macros"]) != macros:
        raise ReportError(f"macro counts differ: {int(counts['macros'])} and {macros}")
    if not re.search(r"^Endpoint \S+, slack -?[\d.]+", endpoints, re.MULTILINE):
        raise ReportError("endpoints.rpt holds no endpoint")

    worst_slack = counts["worst_slack"]
    failing = len(re.findall(r"^Endpoint \S+, slack -", endpoints, re.MULTILINE))
    # The estimate counts placed wires and the clock tree, the netlist timing
    # counts ideal clocks and wires by fan-out, so either can miss alone.
    estimate_status = "met" if estimate_slack >= 0 else "MISSED"
    netlist_status = "met" if worst_slack >= 0 else "MISSED"
    status = "met" if estimate_status == netlist_status == "met" else "MISSED"

    lines = [
        f"top: {top}",
        f"clock_period_ps: {period:.0f}",
        f"timing: {status}",
        f"estimate_timing: {estimate_status}",
        f"netlist_timing: {netlist_status}",
        f"wns_ps: {wns:.1f}",
        f"tns_ps: {tns:.1f}",
        f"worst_slack_ps: {worst_slack:.1f}",
        f"failing_endpoints: {failing}{'+' if failing >= 200 else ''}",
        f"estimate_slack_ps: {estimate_slack:.0f}",
        f"clock_out_of_reach: {'yes' if out_of_reach else 'no'}",
        f"speed_build_spare_ps: {headroom}",
        f"reg2reg_slack_ps: {reg_paths[0]['slack']}",
        f"reg2reg_start: {reg_paths[0]['startpoint']}",
        f"reg2reg_end: {reg_paths[0]['endpoint']}",
        f"cells: {cells}",
        f"registers: {int(counts['registers'])}",
        f"macros: {macros}",
        f"area_um2: {area:.1f}",
    ]
    for index, path in enumerate(paths[:PATHS_SHOWN]):
        lines.append(
            f"path_{index}: {path['slack']:.1f} ps from {path['startpoint']} to {path['endpoint']}")
    return lines, status, {
        "wns": worst_slack,
        "reg2reg": reg_paths[0]["slack"],
        "cells": cells,
        "macros": macros,
        "status": status,
        "estimate": estimate_slack,
    }


def update_table(table_path, top, row):
    header = (f"{'top':<18} {'timing':<7} {'estimate_ps':>11} {'slack_ps':>9} {'reg2reg_ps':>11} "
              f"{'cells':>8} {'macros':>6}")
    rows = {}
    if table_path.is_file():
        for line in table_path.read_text().splitlines()[1:]:
            if line.strip():
                rows[line.split()[0]] = line
    rows[top] = (f"{top:<18} {row['status']:<7} {row['estimate']:>11.0f} {row['wns']:>9.1f} "
                 f"{row['reg2reg']:>11.1f} "
                 f"{row['cells']:>8} {row['macros']:>6}")
    table_path.write_text(header + "\n" + "\n".join(rows[name] for name in sorted(rows)) + "\n")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: synth_summary.py TOP OUT_DIR TABLE")
    top, out_dir, table = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    try:
        lines, status, row = summarize(top, out_dir)
    except ReportError as error:
        print(f"synth: {top}: report check failed: {error}", file=sys.stderr)
        sys.exit(1)
    (out_dir / "summary.txt").write_text("\n".join(lines) + "\n")
    update_table(table, top, row)
    print("\n".join(lines))
    if status != "met":
        print(f"synth: {top} misses the clock (estimate {row['estimate']:.0f} ps, "
              f"netlist timing {row['wns']:.1f} ps), see {out_dir}/paths.rpt")


if __name__ == "__main__":
    main()
