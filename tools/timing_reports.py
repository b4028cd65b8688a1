"""Readers of the corner and reset timing reports that the layout and placement summaries share."""

import math
import re

CORNERS = ("WC", "BC")
CORNER_HEADER = ["corner", "setup_ws", "setup_tns", "hold_ws", "hold_tns"]
RESET_HEADER = ["corner", "recovery_timed", "recovery_ws", "removal_timed", "removal_ws"]

# Slack that OpenROAD gives when no path is timed
UNTIMED_SLACK = 1e29


class Checks:
    """Collects the reasons for which a unit or a run fails."""

    def __init__(self):
        self.reasons = []

    def fail(self, reason):
        self.reasons.append(reason)
        return None

    def read(self, path, what):
        try:
            text = path.read_text()
        except OSError:
            return self.fail(f"{what}: {path} is missing or unreadable")
        if not text.strip():
            return self.fail(f"{what}: {path} is empty")
        return text


def finite(value):
    return math.isfinite(value) and abs(value) < UNTIMED_SLACK


def corner_slacks(checks, path):
    """Setup and hold slack of each corner, with every corner required once."""
    text = checks.read(path, "corner slack")
    if text is None:
        return {}
    lines = [line for line in text.splitlines() if line.strip()]
    if lines[0].split() != CORNER_HEADER:
        checks.fail(f"corner slack: {path} does not start with its header")
    slacks = {}
    for line in lines[1:]:
        words = line.split()
        try:
            values = [float(v) for v in words[1:]]
        except ValueError:
            values = []
        if len(words) != len(CORNER_HEADER) or len(values) != len(CORNER_HEADER) - 1:
            checks.fail(f"corner slack: line not understood in {path}: {line.strip()}")
            continue
        if words[0] in slacks:
            checks.fail(f"corner slack: corner {words[0]} twice in {path}")
        if not all(finite(v) for v in values):
            checks.fail(f"corner slack: corner {words[0]} has no timed path in {path}")
            continue
        slacks[words[0]] = values
    for corner in CORNERS:
        if corner not in slacks:
            checks.fail(f"corner slack: no figures for corner {corner} in {path}")
    for corner in slacks:
        if corner not in CORNERS:
            checks.fail(f"corner slack: unexpected corner {corner} in {path}")
    return slacks


def reset_timing(checks, path):
    """Recovery and removal of the reset pins at each corner.

    Every reset pin must have a timed recovery and removal path at every
    corner, and a run that finds no reset pin at all fails too.
    """
    text = checks.read(path, "reset timing")
    if text is None:
        return {}
    lines = [line for line in text.splitlines() if line.strip()]
    count = re.fullmatch(r"reset_pins (\d+)", lines[0].strip())
    if not count or len(lines) < 2 or lines[1].split() != RESET_HEADER:
        checks.fail(f"reset timing: {path} does not start with its header")
        return {}
    pins = int(count.group(1))
    if pins == 0:
        checks.fail(f"reset timing: {path} finds no reset pin")
    slacks = {}
    for line in lines[2:]:
        words = line.split()
        try:
            timed = [int(words[1]), int(words[3])]
            worst = [None if w == "-" else float(w) for w in (words[2], words[4])]
        except (ValueError, IndexError):
            timed = None
        if timed is None or len(words) != len(RESET_HEADER) or words[0] in slacks:
            checks.fail(f"reset timing: line not understood in {path}: {line.strip()}")
            continue
        for name, number, slack in zip(("recovery", "removal"), timed, worst):
            if number != pins or (number and slack is None):
                checks.fail(f"reset timing: {name} timed on {number} of {pins} reset pins "
                            f"at corner {words[0]}")
            elif slack is not None and slack < 0:
                checks.fail(f"reset timing: {name} {slack:.1f} ps at corner {words[0]}")
        slacks[words[0]] = worst
    for corner in CORNERS:
        if corner not in slacks:
            checks.fail(f"reset timing: no figures for corner {corner} in {path}")
    return slacks
