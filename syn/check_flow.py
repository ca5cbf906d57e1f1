#!/usr/bin/env python3
"""Reads the OpenROAD flow metrics of one run and fails on any missing figure, negative slack or DRC."""
import json
import sys
from pathlib import Path

STAGES = {
    # stage name: (metrics file, prefix, needs routing figures)
    "floorplan": ("2_1_floorplan.json", "floorplan", False),
    "finish": ("6_report.json", "finish", True),
}


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: check_flow.py WORK_DIR DESIGN_NICKNAME {floorplan|finish}")
    work, nick, stage = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    logs = work / "logs" / "asap7" / nick / "base"
    name, prefix, routed = STAGES[stage]
    try:
        metrics = json.loads((logs / name).read_text())
    except (OSError, ValueError) as error:
        sys.exit(f"{nick}: no readable metrics in {logs / name}: {error}")

    def figure(data, key):
        if key not in data:
            sys.exit(f"{nick}: metric {key} missing from the {stage} report")
        return float(data[key])

    setup = figure(metrics, f"{prefix}__timing__setup__ws")
    hold = figure(metrics, f"{prefix}__timing__hold__ws")
    cells = int(figure(metrics, f"{prefix}__design__instance__count"))
    area = figure(metrics, f"{prefix}__design__instance__area")
    failures = []
    if setup < 0:
        failures.append(f"setup slack {setup:.1f} ps")
    if hold < 0:
        failures.append(f"hold slack {hold:.1f} ps")
    line = f"{nick} {stage}: {cells} cells, {area:.1f} um2, setup slack {setup:.1f} ps, hold slack {hold:.1f} ps"
    if routed:
        route = json.loads((logs / "5_2_route.json").read_text())
        drc = int(figure(route, "detailedroute__route__drc_errors"))
        line += f", {drc} DRC"
        if drc:
            failures.append(f"{drc} routing DRC violations")
    print(line)
    if failures:
        sys.exit(f"{nick}: " + ", ".join(failures))


if __name__ == "__main__":
    main()
