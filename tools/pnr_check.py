#!/usr/bin/env python3
# =============================================================================
# pnr_check.py : sign-off checks on the flow's layout metrics
# =============================================================================
"""Fail unless the layout is fully routed, clean, meets setup, hold, reset
recovery and removal and the setup and hold of paths through clear and preset
arcs, and has a minimum and a maximum delay on every port but the clock.

Usage: pnr_check.py LOGS CORNERS RESULTS, with CORNERS the file of
corner_slack.tcl and RESULTS the folder of 6_final.v and 6_final.sdc.
"""

import json
import re
import sys
from pathlib import Path

PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s.*-(min|max)\s.*\[get_ports \{([^}]*)\}\]")

CHECKS = ("setup", "hold", "recovery", "removal")
CORNERS = ("slow", "fast")
CORNER_SLACKS = tuple(f"{check}_{corner}" for check in CHECKS for corner in CORNERS)
RESET_PINS = tuple(f"{check}_pins_{corner}" for check in ("recovery", "removal")
                   for corner in CORNERS)
CLEAR_CHECKS = ("setup", "hold")
CLEAR_KINDS = ("port", "data", "held")
CLEAR_COUNTED = ("port", "data")
CLEAR_ENDS = tuple(f"clear_{check}_{kind}_ends_{corner}" for check in CLEAR_CHECKS
                   for kind in CLEAR_KINDS for corner in CORNERS)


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
        if len(words) != 2:
            continue
        try:
            value[words[0]] = float(words[1])
        except ValueError:
            value[words[0]] = words[1]
    for key in ("die_width_um", "die_height_um") + CORNER_SLACKS + RESET_PINS + CLEAR_ENDS:
        if key not in value:
            sys.exit(f"{key} missing in {path}")
    return value


def clear_worst(corner):
    """Worst slack through a clear arc per check and corner, over the ends
    that count, as text for the summary line."""
    worst = {}
    for check in CLEAR_CHECKS:
        for side in CORNERS:
            slacks = [corner[f"clear_{check}_{kind}_{side}"] for kind in CLEAR_COUNTED
                      if corner[f"clear_{check}_{kind}_ends_{side}"] > 0]
            worst[f"{check}_{side}"] = f"{min(slacks):6.3f}" if slacks else "  none"
    worst["ends"] = " ".join(f"{kind} {corner[f'clear_setup_{kind}_ends_slow']:.0f}"
                             for kind in CLEAR_KINDS)
    return worst


def port_bits(netlist):
    """Ports of the top module, bit by bit, with their direction."""
    if not netlist.is_file():
        sys.exit(f"missing netlist {netlist}")
    bits = {}
    for line in netlist.read_text().splitlines():
        if line.startswith("endmodule"):
            break
        match = PORT_DECL.match(line)
        if not match:
            continue
        direction, msb, lsb, names = match.groups()
        for name in (word.strip() for word in names.split(",")):
            if msb is None:
                bits[name] = direction
                continue
            low, high = sorted((int(msb), int(lsb)))
            for index in range(low, high + 1):
                bits[f"{name}[{index}]"] = direction
    if not bits:
        sys.exit(f"no ports found in {netlist}")
    return bits


def unconstrained_ports(results):
    """Port bits that lack a minimum or a maximum delay, the clock aside."""
    results = Path(results)
    sdc = results / "6_final.sdc"
    if not sdc.is_file():
        sys.exit(f"missing constraints {sdc}")
    bits = port_bits(results / "6_final.v")
    clocks = set(re.findall(r"^create_clock\s.*\[get_ports \{([^}]*)\}\]",
                            sdc.read_text(), re.MULTILINE))
    delays = {}
    for line in sdc.read_text().splitlines():
        match = PORT_DELAY.match(line)
        if match:
            kind, bound, ports = match.groups()
            for port in ports.split():
                delays.setdefault((kind, port), set()).add(bound)
    missing = []
    for port, direction in sorted(bits.items()):
        if port in clocks:
            continue
        if delays.get((direction, port), set()) != {"min", "max"}:
            missing.append(port)
    return len(bits), missing


def main():
    if len(sys.argv) != 4:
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
    for name in CORNER_SLACKS:
        if corner[name] < 0:
            faults.append(f"{name.replace('_', ' slack ')} {corner[name]:.3f} ns")
    for name in RESET_PINS:
        if corner[name] < 1:
            faults.append(f"no {name.split('_')[0]} check at the {name.split('_')[2]} corner")
    clear = clear_worst(corner)
    for check in CLEAR_CHECKS:
        for side in CORNERS:
            if sum(corner[f"clear_{check}_{kind}_ends_{side}"] for kind in CLEAR_KINDS) < 1:
                faults.append(f"no {check} path through a clear arc at the {side} corner")
            for kind in CLEAR_COUNTED:
                key = f"clear_{check}_{kind}"
                if corner[f"{key}_ends_{side}"] > 0 and corner[f"{key}_{side}"] < 0:
                    faults.append(f"clear arc {check} slack {side} {corner[f'{key}_{side}']:.3f} ns "
                                  f"({corner[f'{key}_from_{side}']} to {corner[f'{key}_to_{side}']})")
    ports, missing = unconstrained_ports(sys.argv[3])
    if missing:
        faults.append(f"{len(missing)} ports without both port delays ({' '.join(missing[:4])})")
    # A layout whose later steps left out the reset checks or the clear arcs
    # was never repaired for them, whatever the corner timing finds.
    final_sdc = (Path(sys.argv[3]) / "6_final.sdc").read_text()
    if re.search(r"^set sta_recovery_removal_checks_enabled 0", final_sdc, re.MULTILINE):
        faults.append("layout steps ran without recovery and removal checks")
    if not re.search(r"^set sta_preset_clear_arcs_enabled 1", final_sdc, re.MULTILINE):
        faults.append("layout steps ran without clear and preset arcs")

    # The count holds no fill cells and no macros.
    cells = value["cells"]
    print(f"{Path(logs).parts[-2]:8} cells {cells:6.0f} macros {value['macros']:.0f}  "
          f"die {corner['die_width_um']:.0f} x {corner['die_height_um']:.0f} um  "
          f"setup slow {corner['setup_slow']:6.3f} fast {corner['setup_fast']:6.3f} ns  "
          f"hold slow {corner['hold_slow']:5.3f} fast {corner['hold_fast']:5.3f} ns  "
          f"recovery slow {corner['recovery_slow']:6.3f} fast {corner['recovery_fast']:6.3f} ns  "
          f"removal slow {corner['removal_slow']:5.3f} fast {corner['removal_fast']:5.3f} ns "
          f"({corner['recovery_pins_slow']:.0f} pins)  "
          f"clear setup slow {clear['setup_slow']} fast {clear['setup_fast']} ns  "
          f"clear hold slow {clear['hold_slow']} fast {clear['hold_fast']} ns "
          f"({clear['ends']} ends)  "
          f"drc {value['drc']:.0f}  nets {value['routed'] + value['special']:.0f}/{value['nets']:.0f}  "
          f"ports {ports - len(missing)}/{ports}  "
          f"{'; '.join(faults) or 'clean'}")
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
