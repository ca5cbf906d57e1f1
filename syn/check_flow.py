#!/usr/bin/env python3
"""Reads the OpenROAD flow reports of one run and fails on any missing figure, negative slack or DRC."""
import json
import re
import sys
from pathlib import Path

STAGES = {
    # stage name: (metrics file, prefix, laid out)
    "floorplan": ("2_1_floorplan.json", "floorplan", False),
    "finish": ("6_report.json", "finish", True),
}
CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^corner (\S+) setup (-?[0-9.]+) ps hold (-?[0-9.]+) ps$")


def fail(nick, text):
    sys.exit(f"{nick}: {text}")


def load(nick, path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        fail(nick, f"no readable metrics in {path}: {error}")


def figure(nick, data, key, stage):
    if key not in data:
        fail(nick, f"metric {key} missing from the {stage} report")
    return float(data[key])


def corner_slacks(nick, path):
    """Setup and hold slack per corner from syn/corners.tcl; every line must parse and every corner appear."""
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        fail(nick, f"no corner report {path}: {error}")
    slacks = {}
    for line in lines:
        if line.startswith("corner "):
            match = CORNER_LINE.match(line.strip())
            if not match:
                fail(nick, f"unparsed line in {path.name}: {line!r}")
            slacks[match.group(1)] = (float(match.group(2)), float(match.group(3)))
    missing = [corner for corner in CORNERS if corner not in slacks]
    if missing:
        fail(nick, f"corner report {path.name} has no line for {', '.join(missing)}")
    return slacks


def main():
    if len(sys.argv) != 4 or sys.argv[3] not in STAGES:
        sys.exit("usage: check_flow.py WORK_DIR DESIGN_NICKNAME {floorplan|finish}")
    work, nick, stage = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    logs = work / "logs" / "asap7" / nick / "base"
    name, prefix, laid_out = STAGES[stage]
    metrics = load(nick, logs / name)

    cells = int(figure(nick, metrics, f"{prefix}__design__instance__count", stage))
    area = figure(nick, metrics, f"{prefix}__design__instance__area", stage)
    failures = []

    if not laid_out:
        setup = figure(nick, metrics, f"{prefix}__timing__setup__ws", stage)
        hold = figure(nick, metrics, f"{prefix}__timing__hold__ws", stage)
        print(f"{nick} {stage}: {cells} cells, {area:.1f} um2, setup slack {setup:.1f} ps, hold slack {hold:.1f} ps")
        if setup < 0:
            failures.append(f"setup slack {setup:.1f} ps")
        if hold < 0:
            failures.append(f"hold slack {hold:.1f} ps")
    else:
        utilization = figure(nick, metrics, f"{prefix}__design__instance__utilization", stage)
        route = load(nick, logs / "5_2_route.json")
        drc = int(figure(nick, route, "detailedroute__route__drc_errors", "route"))
        slacks = corner_slacks(nick, logs / "corners.log")
        line = f"{nick} {stage}: {cells} cells, {area:.1f} um2, utilization {100 * utilization:.1f} %, {drc} DRC"
        for corner in CORNERS:
            setup, hold = slacks[corner]
            line += f", {corner} setup {setup:.1f} ps hold {hold:.1f} ps"
            if setup < 0:
                failures.append(f"{corner} setup slack {setup:.1f} ps")
            if hold < 0:
                failures.append(f"{corner} hold slack {hold:.1f} ps")
        if drc:
            failures.append(f"{drc} routing DRC violations")
        print(line)

    if failures:
        fail(nick, ", ".join(failures))


if __name__ == "__main__":
    main()
