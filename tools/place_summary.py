#!/usr/bin/env python3
"""Summary of a top placed with its clock tree, from its synthesis, flow and timing files.

Usage: place_summary.py UNIT WORK_DIR SUMMARY_FILE
Exits 1 unless the placement is legal and the top meets setup and hold at
both corners, with recovery and removal timed on every reset pin. A report
that is missing, empty or holds a line that is not understood is a failure,
and so is a corner that a report leaves out.
"""

import re
import sys
from pathlib import Path

from timing_reports import CORNER_HEADER, CORNERS, Checks, corner_slacks, finite, reset_timing

CHECKS = (("max", "setup"), ("min", "hold"))
PAIR_HEADER = ["pair", "worst_ps", "paths", "failing"]
DESIGN_KEYS = ("die_um", "core_um2", "cells", "cell_um2", "macros", "macro_um2")

# The flow's step logs, in order, and the timing step's own
STEP_LOGS = ("2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
             "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop",
             "3_3_place_gp", "3_4_place_resized", "3_5_place_dp", "4_1_cts")
TIME_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                       r"Peak memory: (\d+)KB\.")


def synth_counts(checks, work):
    path = work / "synth" / "synth_stat.txt"
    text = checks.read(path, "cell count")
    if text is None:
        return None
    match = re.search(r"^\s*(\d+)\s+[\d.]+\s+cells\s*$", text, re.M)
    if not match:
        return checks.fail(f"cell count: no cell total in {path}")
    return int(match.group(1))


def design(checks, reports):
    path = reports / "4_cts_design.rpt"
    text = checks.read(path, "design")
    if text is None:
        return {}
    values = {}
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        try:
            numbers = [float(w) for w in words[1:]]
        except ValueError:
            numbers = []
        if words[0] not in DESIGN_KEYS or not numbers or words[0] in values:
            checks.fail(f"design: line not understood in {path}: {line.strip()}")
            continue
        values[words[0]] = numbers
    for key in DESIGN_KEYS:
        if key not in values:
            checks.fail(f"design: no {key} in {path}")
    return values


def unit_pairs(checks, path):
    """Pair table and the worst path of each pair from one pair report."""
    text = checks.read(path, "unit pairs")
    if text is None:
        return None
    blocks = text.strip().split("\n\n")
    head = blocks[0].splitlines()
    sampled = re.fullmatch(r"sampled (\d+)", head[0].strip())
    if not sampled or len(head) < 2 or head[1].split() != PAIR_HEADER:
        return checks.fail(f"unit pairs: {path} does not start with its header")
    if int(sampled.group(1)) == 0:
        return checks.fail(f"unit pairs: {path} sampled no path")
    pairs = {}
    for line in head[2:]:
        words = line.split()
        try:
            worst, count, failing = float(words[1]), int(words[2]), int(words[3])
        except (ValueError, IndexError):
            worst = None
        if worst is None or len(words) != 4 or not finite(worst):
            checks.fail(f"unit pairs: line not understood in {path}: {line.strip()}")
            continue
        pairs[words[0]] = {"worst": worst, "paths": count, "failing": failing, "worst_path": None}
    for block in blocks[1:]:
        lines = block.splitlines()
        match = re.fullmatch(r"paths (\S+)", lines[0].strip())
        if not match or match.group(1) not in pairs:
            checks.fail(f"unit pairs: block not understood in {path}: {lines[0].strip()}")
            continue
        pair = pairs[match.group(1)]
        for line in lines[1:]:
            words = line.split()
            try:
                slack, cells, buffers = float(words[0]), int(words[1]), int(words[2])
            except (ValueError, IndexError):
                slack = None
            if slack is None or len(words) != 5:
                checks.fail(f"unit pairs: line not understood in {path}: {line.strip()}")
                continue
            if pair["worst_path"] is None:
                pair["worst_path"] = (slack, cells, buffers, words[3], words[4])
    for name, pair in pairs.items():
        if pair["worst_path"] is None:
            checks.fail(f"unit pairs: pair {name} has no paths in {path}")
    return int(sampled.group(1)), pairs


def placement_check(checks, reports):
    path = reports / "4_cts_check.txt"
    text = checks.read(path, "placement check")
    if text is not None and text.strip() != "legal":
        checks.fail(f"placement check: {text.strip()}")


def step_resources(checks, work, logs):
    """Wall time and peak memory of each step, from the flow's time lines."""
    steps = [("synthesis", work / "synth" / "synth.log")]
    steps += [(name, logs / f"{name}.log") for name in STEP_LOGS]
    steps.append(("timing", work / "timing.log"))
    resources = []
    for name, path in steps:
        text = checks.read(path, f"step {name}")
        if text is None:
            continue
        found = TIME_LINE.findall(text)
        if not found:
            checks.fail(f"step {name}: no time line in {path}")
            continue
        hours, minutes, secs, memory = found[-1]
        wall = int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        resources.append((name, wall, int(memory) / 1024 / 1024))
    return resources


def main():
    if len(sys.argv) != 4:
        print("usage: place_summary.py UNIT WORK_DIR SUMMARY_FILE", file=sys.stderr)
        return 2
    unit, work, summary = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    base = Path("asap7") / unit / "base"
    logs = work / "logs" / base
    reports = work / "reports" / base
    checks = Checks()

    synth_cells = synth_counts(checks, work)
    figures = design(checks, reports)
    slacks = corner_slacks(checks, reports / "4_cts_corners.rpt")
    resets = reset_timing(checks, reports / "4_cts_reset.rpt")
    placement_check(checks, reports)
    pair_reports = {}
    for corner in CORNERS:
        for check, name in CHECKS:
            result = unit_pairs(checks, reports / f"4_cts_pairs_{check}_{corner}.rpt")
            if result is not None:
                pair_reports[(corner, name)] = result
    resources = step_resources(checks, work, logs)

    for corner, values in slacks.items():
        if values[0] < 0:
            checks.fail(f"setup: {values[0]:.1f} ps at corner {corner}")
        if values[2] < 0:
            checks.fail(f"hold: {values[2]:.1f} ps at corner {corner}")

    lines = [f"Placement of {unit}"]
    if figures.keys() >= set(DESIGN_KEYS):
        die = figures["die_um"]
        core = figures["core_um2"][0]
        used = figures["cell_um2"][0] + figures["macro_um2"][0]
        lines.append(f"die {die[0]:.0f} x {die[1]:.0f} um, {figures['cells'][0]:.0f} cells "
                     f"({synth_cells if synth_cells is not None else '-'} after synthesis), "
                     f"{figures['macros'][0]:.0f} macros, "
                     f"utilization {100 * used / core:.1f}% of the core")
    lines.append("")
    lines.append(" ".join(f"{word:>10}" for word in CORNER_HEADER))
    for corner in CORNERS:
        if corner in slacks:
            lines.append(f"{corner:>10} " + " ".join(f"{v:10.1f}" for v in slacks[corner]))
    lines.append("")
    lines.append(f"{'corner':>10} {'recovery_ws':>12} {'removal_ws':>12}")
    for corner in CORNERS:
        if corner in resets:
            lines.append(f"{corner:>10} " + " ".join(
                f"{'-' if v is None else f'{v:.1f}':>12}" for v in resets[corner]))
    lines.append("")
    lines.append("Clocks are propagated through the clock tree, and setup and hold were "
                 "repaired after it. Wires are estimated from the placement, with no routing.")

    for (corner, name), (sampled, pairs) in pair_reports.items():
        lines.append("")
        lines.append(f"{name} at {corner}, worst path of each unit pair, from the worst "
                     f"path into each of {sampled} endpoints")
        lines.append(f"{'pair':<24} {'worst_ps':>9} {'paths':>6} {'failing':>7} "
                     f"{'cells':>5} {'bufs':>4}  startpoint -> endpoint")
        for pair_name, pair in sorted(pairs.items(), key=lambda item: item[1]["worst"]):
            _, cells, buffers, start, end = pair["worst_path"]
            lines.append(f"{pair_name:<24} {pair['worst']:9.1f} {pair['paths']:6d} "
                         f"{pair['failing']:7d} {cells:5d} {buffers:4d}  {start} -> {end}")

    if resources:
        lines.append("")
        lines.append(f"{'step':<22} {'minutes':>8} {'peak_GB':>8}")
        for name, wall, memory in resources:
            lines.append(f"{name:<22} {wall / 60:8.1f} {memory:8.2f}")
        lines.append(f"{'total':<22} {sum(r[1] for r in resources) / 60:8.1f} "
                     f"{max(r[2] for r in resources):8.2f}")

    lines.append("")
    lines.append("verdict " + ("pass" if not checks.reasons else "FAIL"))
    lines.extend(f"  {reason}" for reason in checks.reasons)
    summary.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0 if not checks.reasons else 1


if __name__ == "__main__":
    sys.exit(main())
