#!/usr/bin/env python3
import json
import pathlib
import sys

SECTIONS = ("cells", "std_area", "macros", "macro_area", "core_area", "die_area",
            "utilization", "routed_nets", "unrouted_nets", "period")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def main():
    build = sys.argv[1]
    report_path = pathlib.Path(sys.argv[2])
    route_metrics = pathlib.Path(sys.argv[3])
    for path in (report_path, route_metrics):
        if not path.exists():
            sys.exit(f"FAIL pnr {build}: no report at {path}")

    figures = {}
    slacks = {}
    paths = {}
    for line in report_path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "slack":
            slacks[(words[1], words[2])] = (float(words[3]), int(words[4]))
        elif words[0] == "path":
            paths[(words[1], words[2])] = (words[3], words[4])
        else:
            figures[words[0]] = float(words[1])

    metrics = json.loads(route_metrics.read_text())
    drc = metrics.get("detailedroute__route__drc_errors")

    missing = [name for name in SECTIONS if name not in figures]
    missing += [f"{check} at {corner}" for corner in CORNERS for check in CHECKS
                if (corner, check) not in slacks or (corner, check) not in paths]
    if drc is None:
        missing.append("router DRC count")
    if missing:
        sys.exit(f"FAIL pnr {build}: report lacks {', '.join(missing)}")

    print(f"pnr {build}: {int(figures['cells'])} standard cells, {figures['std_area']:.1f} um^2, "
          f"{int(figures['macros'])} macros, {figures['macro_area']:.1f} um^2")
    print(f"pnr {build}: core {figures['core_area']:.1f} um^2, die {figures['die_area']:.1f} um^2, "
          f"utilization {figures['utilization']:.1f}%")
    print(f"pnr {build}: {int(figures['routed_nets'])} nets routed, "
          f"{int(figures['unrouted_nets'])} unrouted, {drc} router DRC violations")
    failed = []
    for corner in CORNERS:
        for check in CHECKS:
            slack, failing = slacks[(corner, check)]
            start, end = paths[(corner, check)]
            print(f"timing {build}: {corner} {check} worst slack {slack:.1f} ps at "
                  f"{figures['period']:.0f} ps, {failing} failing endpoints, from {start} to {end}")
            if slack < 0:
                failed.append(f"{check} at {corner}")

    if figures["unrouted_nets"] > 0:
        failed.append("unrouted nets")
    if drc != 0:
        failed.append("router DRC violations")
    if failed:
        sys.exit(f"FAIL pnr {build}: {', '.join(failed)}")
    print(f"pnr {build} passed")


if __name__ == "__main__":
    main()
