#!/usr/bin/env python3
# ============================================================================
# check_layout.py : sign-off checks on the flow's layout metrics
# ============================================================================

import json
import pathlib
import sys


def main():
    log_dir = pathlib.Path(sys.argv[1])
    route = json.loads((log_dir / "5_2_route.json").read_text())
    finish = json.loads((log_dir / "6_report.json").read_text())
    metrics = {**route, **finish}
    failures = []

    # Routing
    drc = metrics.get("detailedroute__route__drc_errors")
    if drc is None or drc != 0:
        failures.append(f"router DRC violations: {drc}")
    for name, value in metrics.items():
        if "unrouted" in name and value:
            failures.append(f"{name} = {value}")

    # Setup and hold slack, over all corners and per corner where reported
    slacks = {name: value for name, value in metrics.items()
              if name.startswith("finish__timing__")
              and ("__setup__ws" in name or "__hold__ws" in name)}
    if not any("setup" in name for name in slacks) or not any("hold" in name for name in slacks):
        failures.append("setup or hold slack missing from the metrics")
    for name, value in sorted(slacks.items()):
        print(f"{log_dir.parent.name:14s} {name:45s} {value:10.1f}")
        if value < 0:
            failures.append(f"{name} = {value}")

    for failure in failures:
        print(f"{log_dir.parent.name}: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
