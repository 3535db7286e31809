#!/usr/bin/env python3
"""Sign-off checks of a routed layout from the flow's reports and the router's wiring check."""

import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

CORNERS = ("WC", "BC")


def metric(logs, step, name):
    path = logs / f"{step}.json"
    if not path.exists():
        return None
    return json.loads(path.read_text()).get(name)


def corner_slacks(report):
    """Worst slack over the path groups of each 'corner NAME setup|hold' section."""
    slacks = {}
    if not report.exists():
        return slacks
    section = None
    for line in report.read_text().splitlines():
        heading = re.match(r"corner (\S+) (setup|hold)$", line)
        if heading:
            section = heading.groups()
            continue
        row = re.match(r"(\S+)\s+(-?\d+(?:\.\d+)?)$", line.strip())
        if section and row:
            slacks[section] = min(slacks.get(section, float("inf")), float(row.group(2)))
    return slacks


def wiring_faults(database):
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as script:
        script.write(f"read_db {database}\nputs \"wiring faults [check_wiring]\"\n")
    run = subprocess.run(["laypnr", "-exit", script.name], capture_output=True, text=True, check=False)
    faults = [line.split()[-1] for line in run.stdout.splitlines() if line.startswith("wiring faults ")]
    return int(faults[0]) if faults else None


def main():
    logs, results, reports = (Path(arg) for arg in sys.argv[1:4])
    faults = wiring_faults(results / "6_final.odb")
    drc = metric(logs, "5_2_route", "detailedroute__route__drc_errors")
    antenna = metric(logs, "5_2_route", "detailedroute__antenna__violating__nets")
    slacks = corner_slacks(reports / "6_corner_slack.rpt")

    # A figure that is missing fails its check
    checks = [
        ("every net routed", faults == 0, f"{faults} wiring faults"),
        ("no routing violation", drc == 0, f"{drc} violations"),
        ("no antenna violation", antenna == 0, f"{antenna} nets"),
    ]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = slacks.get((corner, check))
            detail = "no report section" if slack is None else f"worst {slack} ps"
            checks.append((f"{check} slack at {corner}", slack is not None and slack >= 0, detail))

    failed = 0
    for name, passed, detail in checks:
        print(f"{'passed' if passed else 'FAILED'}   layout {name}: {detail}")
        failed += not passed
    cells = metric(logs, "6_report", "finish__design__instance__count__stdcell")
    area = metric(logs, "6_report", "finish__design__instance__area")
    print(f"layout figures: {cells} standard cells, {area} um2 of cells and macros")
    print(f"{len(checks) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
