#!/usr/bin/env python3
"""Sign-off checks of a routed layout, from the flow's metrics and the router's wiring check."""

import json
import subprocess
import sys
import tempfile
from pathlib import Path


def metrics(logs, step):
    path = logs / f"{step}.json"
    return json.loads(path.read_text()) if path.exists() else {}


def main():
    logs, results = Path(sys.argv[1]), Path(sys.argv[2])
    final = metrics(logs, "6_report")
    route = metrics(logs, "5_2_route")

    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as script:
        script.write(f"read_db {results / '6_final.odb'}\nputs \"wiring faults [check_wiring]\"\n")
    wiring = subprocess.run(["laypnr", "-exit", script.name], capture_output=True, text=True, check=False)
    faults = [line.split()[-1] for line in wiring.stdout.splitlines() if line.startswith("wiring faults ")]

    # Worst slacks are taken over both corners
    checks = [
        ("every net routed", faults == ["0"], f"check_wiring: {faults[0] if faults else 'did not run'}"),
        ("no routing violation", route.get("detailedroute__route__drc_errors") == 0,
         f"{route.get('detailedroute__route__drc_errors', 'missing')} violations"),
        ("no antenna violation", route.get("detailedroute__antenna__violating__nets") == 0,
         f"{route.get('detailedroute__antenna__violating__nets', 'missing')} nets"),
        ("setup slack", final.get("finish__timing__setup__ws", -1) >= 0,
         f"worst {final.get('finish__timing__setup__ws', 'missing')} ps"),
        ("hold slack", final.get("finish__timing__hold__ws", -1) >= 0,
         f"worst {final.get('finish__timing__hold__ws', 'missing')} ps"),
    ]
    failed = 0
    for name, ok, detail in checks:
        print(f"{'passed' if ok else 'FAILED'}   layout {name}: {detail}")
        failed += not ok
    print(f"{len(checks) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
