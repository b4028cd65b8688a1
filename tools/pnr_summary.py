#!/usr/bin/env python3
"""One line of the layout summary for a unit, from its synthesis, flow and eqcheck files.

Usage: pnr_summary.py UNIT WORK_DIR SUMMARY_FILE
Exits 1 unless every net of the unit is routed with no DRC violation, by the
router and by the check of the finished layout, the unit meets setup and hold
at both corners with recovery and removal timed on every reset pin, and its
routed netlist is proved equal to the RTL. A report that is missing, empty or
holds a line that is not understood is a failure, and so is a corner or a
field that a report leaves out. Every reason is printed and kept under the
unit's line in the summary.
"""

import json
import re
import sys
from pathlib import Path

from timing_reports import CORNERS, Checks, corner_slacks, reset_timing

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
    ("wc_rec", 8),
    ("bc_rec", 8),
    ("wc_rem", 8),
    ("bc_rem", 8),
    ("open", 5),
    ("drc", 6),
    ("check", 6),
    ("eq", 6),
    ("minutes", 7),
    ("verdict", 7),
]

# Lines of a DRC report of OpenROAD and laypnr
DRC_LINE = re.compile(
    r"^(violation type:.*"
    r"|\s+srcs:.*"
    r"|\s+congestion information:.*"
    r"|\s+comment:.*"
    r"|\s+bbox = \(\s*-?[\d.]+,\s*-?[\d.]+\s*\) - \(\s*-?[\d.]+,\s*-?[\d.]+\s*\) on Layer \S+)$"
)


def cell_counts(checks, work):
    path = work / "synth" / "synth_stat.txt"
    text = checks.read(path, "cell count")
    if text is None:
        return None, None
    match = re.search(r"^\s*(\d+)\s+[\d.]+\s+cells\s*$", text, re.M)
    if not match:
        return checks.fail(f"cell count: no cell total in {path}"), None
    macros = sum(int(m.group(1))
                 for m in re.finditer(r"^\s*(\d+)\s+[\d.]+\s+fakeregfile\w*\s*$", text, re.M))
    return int(match.group(1)), macros


def die_size(checks, logs):
    path = logs / "2_1_floorplan.log"
    text = checks.read(path, "die size")
    if text is None:
        return None
    match = re.search(r"Die BBox:\s*\(\s*([\d.]+)\s+([\d.]+)\s*\)\s*\(\s*([\d.]+)\s+([\d.]+)\s*\)", text)
    if not match:
        return checks.fail(f"die size: no Die BBox line in {path}")
    x0, y0, x1, y1 = (float(v) for v in match.groups())
    return f"{x1 - x0:.0f}x{y1 - y0:.0f}"


def violation_count(checks, path, what):
    """Violations in a DRC report. An empty report is a clean one, a missing one is not."""
    try:
        text = path.read_text()
    except OSError:
        return checks.fail(f"{what}: {path} is missing or unreadable")
    count = 0
    for line in text.splitlines():
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            return checks.fail(f"{what}: line not understood in {path}: {line.strip()}")
        if line.startswith("violation type:"):
            count += 1
    return count


def route_drc_count(checks, logs, reports):
    """The router's own count from its metrics, and the length of its report where it wrote one.

    Units with macros are routed in a step of our own, which writes the report
    and no metrics. Where both exist they must agree.
    """
    counts = []
    metrics_path = logs / "5_2_route.json"
    report_path = reports / "5_route_drc.rpt"
    if metrics_path.exists():
        try:
            value = json.loads(metrics_path.read_text())["detailedroute__route__drc_errors"]
        except (OSError, ValueError, KeyError, TypeError):
            return checks.fail(f"route DRC: no DRC count in {metrics_path}")
        if not isinstance(value, int) or value < 0:
            return checks.fail(f"route DRC: count {value!r} in {metrics_path} is not a number")
        counts.append(value)
    if report_path.exists() or not counts:
        value = violation_count(checks, report_path, "route DRC")
        if value is None:
            return None
        counts.append(value)
    if len(set(counts)) > 1:
        checks.fail(f"route DRC: {metrics_path.name} and {report_path.name} disagree ({counts})")
    return max(counts)


def final_check_log(checks, logs, count):
    """The log of the final check must give the report's count and no wiring fault.

    laypnr's check_drc notes opens, dead ends and empty sites in its log
    (DRT-9953) without putting them in the report, so the log is read too.
    """
    path = logs / "6_report.log"
    text = checks.read(path, "final DRC log")
    if text is None:
        return
    found = re.findall(r"check_drc: (\d+) violations", text)
    if not found:
        checks.fail(f"final DRC log: no violation count in {path}")
    elif count is not None and int(found[-1]) != count:
        checks.fail(f"final DRC log: {path} counts {found[-1]} violations, the report {count}")
    for line in text.splitlines():
        if "DRT-9953" in line:
            checks.fail(f"final DRC log: {line.strip()}")


def unrouted_count(checks, reports):
    path = reports / "6_unrouted.txt"
    text = checks.read(path, "unrouted nets")
    if text is None:
        return None
    if not re.fullmatch(r"\s*\d+\s*", text):
        return checks.fail(f"unrouted nets: {path} holds no count")
    return int(text)


def equivalence(checks, work):
    path = work / "eq" / "result.txt"
    text = checks.read(path, "equivalence")
    if text is None:
        return None
    return text.strip()


def seconds(path):
    try:
        return int(path.read_text().strip())
    except (OSError, ValueError):
        return 0


def main():
    if len(sys.argv) != 4:
        print("usage: pnr_summary.py UNIT WORK_DIR SUMMARY_FILE", file=sys.stderr)
        return 2
    unit, work, summary = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    base = Path("asap7") / unit / "base"
    logs = work / "logs" / base
    reports = work / "reports" / base
    checks = Checks()

    cells, macros = cell_counts(checks, work)
    die = die_size(checks, logs)
    slacks = corner_slacks(checks, reports / "6_corners.rpt")
    resets = reset_timing(checks, reports / "6_reset.rpt")
    drc = route_drc_count(checks, logs, reports)
    check = violation_count(checks, reports / "6_drc.rpt", "final DRC")
    final_check_log(checks, logs, check)
    unrouted = unrouted_count(checks, reports)
    eq = equivalence(checks, work)
    minutes = sum(seconds(p) for p in (work / "synth" / "seconds.txt", work / "flow_seconds.txt",
                                       work / "eq" / "seconds.txt")) / 60

    wc = slacks.get("WC")
    bc = slacks.get("BC")
    hold = min(s[2] for s in slacks.values()) if slacks else None
    for corner, values in slacks.items():
        if values[0] < 0:
            checks.fail(f"setup: {values[0]:.1f} ps at corner {corner}")
        if values[2] < 0:
            checks.fail(f"hold: {values[2]:.1f} ps at corner {corner}")
    if unrouted:
        checks.fail(f"unrouted nets: {unrouted} in the finished layout")
    if drc:
        checks.fail(f"route DRC: the router left {drc} violations")
    if check:
        checks.fail(f"final DRC: the check of the finished layout found {check} violations")
    if eq is not None and eq != "pass":
        checks.fail(f"equivalence: {eq}, not proved")
    closed = not checks.reasons

    def show(value, digits=0):
        if value is None:
            return "-"
        return f"{value:.{digits}f}" if isinstance(value, float) else str(value)

    values = [unit, show(cells), show(macros), show(die),
              show(wc[0] if wc else None), show(wc[1] if wc else None),
              show(bc[0] if bc else None), show(bc[1] if bc else None),
              show(hold),
              *(show(resets.get(corner, [None, None])[index]) for index in (0, 1)
                for corner in CORNERS),
              show(unrouted), show(drc), show(check),
              show(eq.split()[0] if eq else None), f"{minutes:.1f}",
              "pass" if closed else "FAIL"]
    lines = []
    if not summary.exists():
        lines.append(" ".join(name.ljust(width) for name, width in COLUMNS).rstrip())
    lines.append(" ".join(v.ljust(width) for v, (_, width) in zip(values, COLUMNS)).rstrip())
    lines.extend(f"  {unit}: {reason}" for reason in checks.reasons)
    with summary.open("a") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines[-1 - len(checks.reasons):]))
    return 0 if closed else 1


if __name__ == "__main__":
    sys.exit(main())
