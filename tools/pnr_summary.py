#!/usr/bin/env python3
"""One line of the layout summary for a unit, from its synthesis, flow and eqcheck files.

Usage: pnr_summary.py UNIT WORK_DIR SUMMARY_FILE
Exits 1 unless every net of the unit is routed with no DRC violation, by the
router and by the check of the finished layout, the unit meets setup and hold
at every corner, and its routed netlist is proved equal to the RTL. A file that
is missing or unreadable counts as a failure.
"""

import json
import re
import sys
from pathlib import Path

COLUMNS = [
    ("unit", 16),
    ("cells", 7),
    ("macros", 6),
    ("die_um", 11),
    ("wc_wns", 8),
    ("wc_tns", 9),
    ("bc_wns", 8),
    ("bc_tns", 9),
    ("hold_ws", 8),
    ("open", 5),
    ("drc", 6),
    ("check", 6),
    ("eq", 6),
    ("minutes", 7),
    ("verdict", 7),
]


def read_text(path):
    try:
        return path.read_text()
    except OSError:
        return None


def cell_counts(work, unit):
    text = read_text(work / "synth" / "synth_stat.txt")
    if text is None:
        return None, None
    match = re.search(r"^\s*(\d+)\s+[\d.]+\s+cells\s*$", text, re.M)
    macros = sum(int(m.group(1)) for m in re.finditer(r"^\s*(\d+)\s+[\d.]+\s+fakeregfile\w*\s*$", text, re.M))
    return (int(match.group(1)) if match else None), macros


def die_size(logs):
    text = read_text(logs / "2_1_floorplan.log")
    if text is None:
        return None
    match = re.search(r"Die BBox:\s*\(\s*([\d.]+)\s+([\d.]+)\s*\)\s*\(\s*([\d.]+)\s+([\d.]+)\s*\)", text)
    if not match:
        return None
    x0, y0, x1, y1 = (float(v) for v in match.groups())
    return f"{x1 - x0:.0f}x{y1 - y0:.0f}"


def corner_slacks(reports):
    text = read_text(reports / "6_corners.rpt")
    slacks = {}
    if text is None:
        return slacks
    for line in text.splitlines()[1:]:
        words = line.split()
        if len(words) == 5:
            try:
                slacks[words[0]] = [float(v) for v in words[1:]]
            except ValueError:
                pass
    return slacks


def violation_count(report):
    text = read_text(report)
    if text is None:
        return None
    return len(re.findall(r"^violation type:", text, re.M))


def drc_count(logs, reports):
    """The router's own count, or the length of its report where the router wrote no metrics."""
    try:
        metrics = json.loads((logs / "5_2_route.json").read_text())
        return metrics.get("detailedroute__route__drc_errors")
    except (OSError, ValueError):
        return violation_count(reports / "5_route_drc.rpt")


def seconds(path):
    text = read_text(path)
    try:
        return int(text.strip()) if text else 0
    except ValueError:
        return 0


def main():
    unit, work, summary = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    base = Path("asap7") / unit / "base"
    logs = work / "logs" / base
    reports = work / "reports" / base

    cells, macros = cell_counts(work, unit)
    die = die_size(logs)
    slacks = corner_slacks(reports)
    drc = drc_count(logs, reports)
    check = violation_count(reports / "6_drc.rpt")
    unrouted_text = read_text(reports / "6_unrouted.txt")
    unrouted = int(unrouted_text) if unrouted_text and unrouted_text.strip().isdigit() else None
    eq_text = read_text(work / "eq" / "result.txt")
    eq = eq_text.split()[0] if eq_text else None
    minutes = sum(seconds(p) for p in (work / "synth" / "seconds.txt", work / "flow_seconds.txt",
                                       work / "eq" / "seconds.txt")) / 60

    wc = slacks.get("WC")
    bc = slacks.get("BC")
    hold = min(s[2] for s in slacks.values()) if slacks else None
    closed = (wc is not None and bc is not None and wc[0] >= 0 and bc[0] >= 0
              and hold >= 0 and unrouted == 0 and drc == 0 and check == 0 and eq == "pass")

    def show(value, digits=0):
        if value is None:
            return "-"
        return f"{value:.{digits}f}" if isinstance(value, float) else str(value)

    values = [unit, show(cells), show(macros), show(die),
              show(wc[0] if wc else None), show(wc[1] if wc else None),
              show(bc[0] if bc else None), show(bc[1] if bc else None),
              show(hold), show(unrouted), show(drc), show(check), show(eq), f"{minutes:.1f}",
              "pass" if closed else "FAIL"]
    lines = []
    if not summary.exists():
        lines.append(" ".join(name.ljust(width) for name, width in COLUMNS).rstrip())
    lines.append(" ".join(v.ljust(width) for v, (_, width) in zip(values, COLUMNS)).rstrip())
    with summary.open("a") as out:
        out.write("\n".join(lines) + "\n")
    print(lines[-1])
    return 0 if closed else 1


if __name__ == "__main__":
    sys.exit(main())
