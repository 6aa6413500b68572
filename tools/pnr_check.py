#!/usr/bin/env python3
# =============================================================================
# pnr_check.py : sign-off checks on the flow's layout metrics
# =============================================================================
"""Fail unless the layout is fully routed, clean and meets setup and hold."""

import json
import sys
from pathlib import Path


def load(logs, step):
    path = Path(logs) / f"{step}.json"
    if not path.is_file():
        sys.exit(f"missing metrics {path}")
    return json.loads(path.read_text())


def main():
    logs = sys.argv[1]
    route = load(logs, "5_2_route")
    final = load(logs, "6_report")
    keys = {
        "drc": (route, "detailedroute__route__drc_errors"),
        "routed": (route, "detailedroute__route__net"),
        "special": (route, "detailedroute__route__net__special"),
        "nets": (final, "finish__design__nets"),
        "setup_ws": (final, "finish__timing__setup__ws"),
        "hold_ws": (final, "finish__timing__hold__ws"),
        "setup_count": (final, "finish__timing__drv__setup_violation_count"),
        "hold_count": (final, "finish__timing__drv__hold_violation_count"),
    }
    value = {}
    for name, (metrics, key) in keys.items():
        if key not in metrics:
            sys.exit(f"metric {key} missing in {logs}")
        value[name] = float(metrics[key])

    faults = []
    if value["drc"] != 0:
        faults.append(f"{value['drc']:.0f} router DRC violations")
    if value["routed"] + value["special"] != value["nets"]:
        faults.append("not every net routed")
    if value["setup_ws"] < 0 or value["setup_count"] > 0:
        faults.append(f"setup slack {value['setup_ws']:.3f} ns")
    if value["hold_ws"] < 0 or value["hold_count"] > 0:
        faults.append(f"hold slack {value['hold_ws']:.3f} ns")

    print(f"{Path(logs).parts[-2]:10} setup {value['setup_ws']:7.3f} ns  "
          f"hold {value['hold_ws']:6.3f} ns  drc {value['drc']:.0f}  "
          f"nets {value['nets']:.0f}  {'; '.join(faults) or 'clean'}")
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
