#!/usr/bin/env python3
import json
import math
import pathlib
import sys

SECTIONS = ("cells", "std_area", "macros", "macro_area", "core_area", "die_area",
            "utilization", "routed_nets", "unrouted_nets", "period")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def number_of(word):
    value = float(word)
    if not math.isfinite(value):
        raise ValueError
    return value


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
    for number, line in enumerate(report_path.read_text().splitlines(), start=1):
        words = line.split()
        if not words:
            continue
        try:
            key = tuple(words[1:3])
            if words[0] in ("slack", "path") and (len(words) != 5 or words[2] not in CHECKS):
                raise ValueError
            if words[0] == "slack" and key not in slacks:
                slacks[key] = (number_of(words[3]), int(words[4]))
            elif words[0] == "path" and key not in paths:
                paths[key] = (words[3], words[4])
            elif words[0] in SECTIONS and len(words) == 2 and words[0] not in figures:
                figures[words[0]] = number_of(words[1])
            else:
                raise ValueError
        except ValueError:
            sys.exit(f"FAIL pnr {build}: line {number} of {report_path} is not understood: "
                     f"{line.strip()}")

    try:
        metrics = json.loads(route_metrics.read_text())
        drc = metrics.get("detailedroute__route__drc_errors")
    except (ValueError, AttributeError):
        sys.exit(f"FAIL pnr {build}: {route_metrics} is not a metrics file")

    missing = [name for name in SECTIONS if name not in figures]
    # a corner that the flow adds is checked too
    corners = list(CORNERS) + sorted({corner for corner, _ in [*slacks, *paths]} - set(CORNERS))
    missing += [f"{check} at {corner}" for corner in corners for check in CHECKS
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
    for corner in corners:
        for check in CHECKS:
            slack, failing = slacks[(corner, check)]
            start, end = paths[(corner, check)]
            print(f"timing {build}: {corner} {check} worst slack {slack:.1f} ps at "
                  f"{figures['period']:.0f} ps, {failing} failing endpoints, from {start} to {end}")
            if slack < 0 or failing > 0:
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
