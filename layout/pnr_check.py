#!/usr/bin/env python3
"""Release checks on a finished layout: routing, router DRC and slack at each corner."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    print(f"FAIL layout check: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def signoff_figures(reports):
    figures = {}
    for number, line in enumerate(read(reports / "6_signoff.rpt").splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] in ("setup_ws", "setup_tns", "hold_ws", "hold_tns") and len(words) == 3:
            figures[(words[0], words[1])] = float(words[2])
        elif words[0] == "die_um" and len(words) == 3:
            figures["die_um"] = f"{words[1]} x {words[2]}"
        elif len(words) == 2:
            figures[words[0]] = words[1]
        else:
            fail(f"6_signoff.rpt line {number} not understood: {line}")
    return figures


def router_violations(reports, logs):
    """Violations in the router's last report and in its metrics; both must be there."""
    metric = None
    for path in sorted(logs.glob("5_2_route*.json")):
        data = json.loads(path.read_text())
        for key, value in data.items():
            if key.endswith("route__drc_errors"):
                metric = int(value)
    if metric is None:
        fail(f"no route__drc_errors metric in {logs}/5_2_route*.json")

    report = reports / "5_route_drc.rpt"
    counted = 0
    if report.is_file():
        counted = sum(1 for line in report.read_text().splitlines()
                      if line.startswith("violation type"))
    elif metric != 0:
        fail(f"{metric} router violations and no {report}")
    if counted != metric:
        fail(f"router violations disagree: {counted} in {report.name}, {metric} in the metrics")
    return metric


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_check.py REPORTS LOGS")
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])

    figures = signoff_figures(reports)
    for key in ("cells", "std_cell_area_um2", "macro_area_um2", "core_area_um2",
                "utilization_pct", "signal_nets", "unrouted_nets", "design_routed",
                "control_tree_faults"):
        if key not in figures:
            fail(f"no {key} in 6_signoff.rpt")
    for corner in CORNERS:
        for key in ("setup_ws", "setup_tns", "hold_ws", "hold_tns"):
            if (key, corner) not in figures:
                fail(f"no {key} for corner {corner} in 6_signoff.rpt")
    violations = router_violations(reports, logs)

    print(f"cells            {figures['cells']} (without fill, taps and decaps)")
    print(f"std cell area    {figures['std_cell_area_um2']} um2")
    print(f"macro area       {figures['macro_area_um2']} um2")
    print(f"core area        {figures['core_area_um2']} um2 (die {figures.get('die_um', '?')} um)")
    print(f"utilization      {figures['utilization_pct']} %")
    print(f"signal nets      {figures['signal_nets']}, unrouted {figures['unrouted_nets']}")
    print(f"router DRC       {violations}")
    print(f"clock and clear pins off their trees {figures['control_tree_faults']}")
    for corner in CORNERS:
        print(f"{corner} setup        WNS {figures[('setup_ws', corner)]:.1f} ps"
              f"  TNS {figures[('setup_tns', corner)]:.1f} ps")
        print(f"{corner} hold         WNS {figures[('hold_ws', corner)]:.1f} ps"
              f"  TNS {figures[('hold_tns', corner)]:.1f} ps")

    misses = []
    if int(figures["unrouted_nets"]) != 0 or figures["design_routed"] != "1":
        misses.append(f"unrouted nets: {figures['unrouted_nets']}")
    if int(figures["control_tree_faults"]) != 0:
        misses.append(f"clock or clear pins driven other than by their trees: "
                      f"{figures['control_tree_faults']}")
    if violations != 0:
        misses.append(f"router DRC violations: {violations}")
    for corner in CORNERS:
        for key, name in (("setup_ws", "setup"), ("hold_ws", "hold")):
            if figures[(key, corner)] < 0:
                misses.append(f"negative {name} slack at {corner}: {figures[(key, corner)]:.1f} ps")
    if misses:
        print(f"worst paths in {reports / '6_signoff_paths.rpt'}")
        fail("; ".join(misses))
    print("PASS layout checks")


if __name__ == "__main__":
    main()
