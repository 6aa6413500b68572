#!/usr/bin/env python3
# =============================================================================
# pnr_check.py : sign-off checks on the flow's layout metrics
# =============================================================================
"""Fail unless the layout is fully routed, clean and meets setup and hold.

Usage: pnr_check.py LOGS CORNERS, with CORNERS the file of corner_slack.tcl.
"""

import json
import sys
from pathlib import Path


def load(logs, step):
    path = Path(logs) / f"{step}.json"
    if not path.is_file():
        sys.exit(f"missing metrics {path}")
    return json.loads(path.read_text())


def load_corners(path):
    path = Path(path)
    if not path.is_file():
        sys.exit(f"missing corner slacks {path}")
    value = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            value[words[0]] = float(words[1])
    for key in ("die_width_um", "die_height_um", "setup_slow", "hold_slow",
                "setup_fast", "hold_fast"):
        if key not in value:
            sys.exit(f"{key} missing in {path}")
    return value


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    logs = sys.argv[1]
    route = load(logs, "5_2_route")
    final = load(logs, "6_report")
    corner = load_corners(sys.argv[2])
    keys = {
        "drc": (route, "detailedroute__route__drc_errors"),
        "routed": (route, "detailedroute__route__net"),
        "special": (route, "detailedroute__route__net__special"),
        "nets": (final, "finish__design__nets"),
        "cells": (final, "finish__design__instance__count__stdcell"),
        "macros": (final, "finish__design__instance__count__macros"),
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
    for name in ("setup_slow", "hold_slow", "setup_fast", "hold_fast"):
        if corner[name] < 0:
            faults.append(f"{name.replace('_', ' slack ')} {corner[name]:.3f} ns")

    # The count holds no fill cells and no macros.
    cells = value["cells"]
    print(f"{Path(logs).parts[-2]:8} cells {cells:6.0f} macros {value['macros']:.0f}  "
          f"die {corner['die_width_um']:.0f} x {corner['die_height_um']:.0f} um  "
          f"setup slow {corner['setup_slow']:6.3f} fast {corner['setup_fast']:6.3f} ns  "
          f"hold slow {corner['hold_slow']:5.3f} fast {corner['hold_fast']:5.3f} ns  "
          f"drc {value['drc']:.0f}  nets {value['routed'] + value['special']:.0f}/{value['nets']:.0f}  "
          f"{'; '.join(faults) or 'clean'}")
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
