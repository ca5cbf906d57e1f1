#!/usr/bin/env python3
"""Reads the reports of one flow run and fails on a missing figure, slack below its floor or DRC."""
import argparse
import json
import math
import re
import sys
from pathlib import Path

# Setup floor of a unit or level signed off on make synth alone (Slack floor)
SYNTH_FLOOR_PS = 500.0
FLOORS = {"synth": SYNTH_FLOOR_PS, "layout": 0.0}
# Sign-offs whose hold slack before placement must not be negative. A unit signed off on layout gets its
# hold from make pnr, after the clock tree and the hold repair, so before placement its hold figure must
# still parse but a negative one does not fail.
HOLD_HERE = ("synth",)
STAGES = ("floorplan", "netlist", "finish")
CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(r"^corner (\S+) setup (-?[0-9.]+) ps hold (-?[0-9.]+) ps$")
BLACK_BOX_LINE = re.compile(r"^black box (\S+) (\S+)$")
BLACK_BOX_COUNT = re.compile(r"^black boxes: ([0-9]+)$")
CELL_COUNT = re.compile(r"^cells: ([0-9]+)$")
# A timer with no path to time reports a slack of about 1e30 s
NO_PATH_PS = 1e9


def fail(nick, text):
    sys.exit(f"{nick}: {text}")


def hold_note(signoff):
    return "" if signoff in HOLD_HERE else ", hold signed off after layout"


def load(nick, path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        fail(nick, f"no readable metrics in {path}: {error}")


def figure(nick, data, key, stage):
    if key not in data:
        fail(nick, f"metric {key} missing from the {stage} report")
    value = float(data[key])
    if not math.isfinite(value) or abs(value) >= NO_PATH_PS:
        fail(nick, f"metric {key} of the {stage} report is {data[key]}, no timed path")
    return value


def read_lines(nick, path):
    try:
        return path.read_text().splitlines()
    except OSError as error:
        fail(nick, f"no report {path}: {error}")


def corner_slacks(nick, path, lines):
    """Setup and hold slack per corner (syn/corners.tcl, syn/sta_netlist.tcl); every corner must appear once."""
    slacks = {}
    for line in lines:
        if line.startswith("corner "):
            match = CORNER_LINE.match(line.strip())
            if not match:
                fail(nick, f"unparsed line in {path.name}: {line!r}")
            corner, setup, hold = match.group(1), float(match.group(2)), float(match.group(3))
            if corner in slacks:
                fail(nick, f"{path.name} has two lines for corner {corner}")
            for name, value in (("setup", setup), ("hold", hold)):
                if abs(value) >= NO_PATH_PS:
                    fail(nick, f"{path.name} has no timed {name} path at {corner}")
            slacks[corner] = (setup, hold)
    missing = [corner for corner in CORNERS if corner not in slacks]
    if missing:
        fail(nick, f"{path.name} has no corner line for {', '.join(missing)}")
    return slacks


def black_boxes(nick, path, lines):
    """Modules linked without a timing view, from syn/sta_netlist.tcl, with the count it gives."""
    found = {}
    count = cells = None
    for line in lines:
        if line.startswith("black box "):
            match = BLACK_BOX_LINE.match(line.strip())
            if not match:
                fail(nick, f"unparsed line in {path.name}: {line!r}")
            found.setdefault(match.group(1), []).append(match.group(2))
        elif match := BLACK_BOX_COUNT.match(line.strip()):
            count = int(match.group(1))
        elif match := CELL_COUNT.match(line.strip()):
            cells = int(match.group(1))
    if count is None or cells is None:
        fail(nick, f"{path.name} gives no black-box or cell count")
    if count != sum(len(instances) for instances in found.values()):
        fail(nick, f"{path.name} counts {count} black boxes but names {sum(map(len, found.values()))}")
    return found, cells


def judge_corners(slacks, floor, signoff, failures):
    """Text of both corners' slacks, adding to failures the setup below the floor and, where this run
    signs off hold, the negative hold."""
    text = ""
    for corner in CORNERS:
        setup, hold = slacks[corner]
        text += f", {corner} setup {setup:.1f} ps hold {hold:.1f} ps"
        if setup < floor:
            failures.append(f"{corner} setup slack {setup:.1f} ps below the floor of {floor:.0f} ps")
        if hold < 0 and signoff in HOLD_HERE:
            failures.append(f"{corner} hold slack {hold:.1f} ps")
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="the run's work folder")
    parser.add_argument("nick", help="DESIGN_NICKNAME of the run")
    parser.add_argument("stage", choices=STAGES)
    parser.add_argument("signoff", nargs="?", choices=sorted(FLOORS),
                        help="what the run is signed off on, which sets the floor and the hold check before "
                             "layout (needed there)")
    args = parser.parse_args()
    work, nick, stage = args.work, args.nick, args.stage
    if stage == "finish":
        args.signoff = args.signoff or "layout"
    elif args.signoff is None:
        parser.error(f"the {stage} stage needs the run's sign-off (synth or layout)")
    logs = work / "logs" / "asap7" / nick / "base"
    floor = FLOORS[args.signoff]
    failures = []

    if stage == "floorplan":
        # Cells and area of the floorplan, slacks after the hold repair of syn/paths.tcl
        metrics = load(nick, logs / "2_1_floorplan.json")
        cells = int(figure(nick, metrics, "floorplan__design__instance__count", stage))
        area = figure(nick, metrics, "floorplan__design__instance__area", stage)
        path = work / "paths.log"
        slacks = corner_slacks(nick, path, read_lines(nick, path))
        line = f"{nick} {stage}: {cells} cells, {area:.1f} um2"
        line += judge_corners(slacks, floor, args.signoff, failures)
        print(line + f", {args.signoff} sign-off, floor {floor:.0f} ps{hold_note(args.signoff)}")

    elif stage == "netlist":
        path = work / "paths.log"
        lines = read_lines(nick, path)
        slacks = corner_slacks(nick, path, lines)
        found, cells = black_boxes(nick, path, lines)
        line = f"{nick} {stage}: {cells} cells"
        line += judge_corners(slacks, floor, args.signoff, failures)
        named = ", ".join(f"{module} x{len(instances)}" for module, instances in sorted(found.items()))
        line += f", {sum(map(len, found.values()))} black boxes ({named or 'none'})"
        print(line + f", {args.signoff} sign-off, floor {floor:.0f} ps{hold_note(args.signoff)}")
        # A listed black box is read as its unit's model, so nothing may stay empty
        if found:
            failures.append("black boxes " + ", ".join(
                f"{module} ({len(found[module])}, {found[module][0]})" for module in sorted(found)))

    else:
        metrics = load(nick, logs / "6_report.json")
        cells = int(figure(nick, metrics, "finish__design__instance__count", stage))
        area = figure(nick, metrics, "finish__design__instance__area", stage)
        utilization = figure(nick, metrics, "finish__design__instance__utilization", stage)
        route = load(nick, logs / "5_2_route.json")
        drc = int(figure(nick, route, "detailedroute__route__drc_errors", "route"))
        path = logs / "corners.log"
        slacks = corner_slacks(nick, path, read_lines(nick, path))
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
