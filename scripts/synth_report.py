#!/usr/bin/env python3
import math
import pathlib
import re
import sys

MACRO_SHAPE = re.compile(r"fake\w*?_(\d+)x(\d+)$")
SECTIONS = ("cells", "std_area", "macros", "macro_area", "buffers", "registers",
            "clocked_registers", "period", "wns", "tns", "failing_endpoints", "wire_allowance",
            "wns_internal")


def config_value(text, name):
    found = re.search(rf"\b{name}\s*=\s*(\d+)\s*;", text)
    if not found:
        sys.exit(f"FAIL synth: {name} missing from the configuration package")
    return int(found.group(1))


def unit_areas(stat_path, unit_name):
    # cells, standard-cell area and flop area summed over every module below each top-level unit
    units = {}
    for block in stat_path.read_text().split("\n=== ")[1:]:
        name = block.split(" ===", 1)[0]
        if "$" in name:
            parts = name.split("$", 1)[1].split(".")
            unit = parts[1] if len(parts) > 1 else "top"
        elif name == unit_name and unit_name != "nhn_top":
            # a unit synthesized alone keeps its own logic in its top module
            unit = "top"
        else:
            continue
        cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", block, re.M)
        area = re.search(r"Chip area for module '[^']*': ([0-9.]+)", block)
        flops = re.search(r"used for sequential elements: ([0-9.]+)", block)
        if not cells or not area:
            sys.exit(f"FAIL synth: no cell count or area for {name} in {stat_path}")
        macro_area = sum(float(value) for value in
                         re.findall(r"^\s+\d+\s+([0-9.E+]+)\s+fake\w+$", block, re.M))
        total = units.setdefault(unit, [0, 0.0, 0.0])
        total[0] += int(cells.group(1))
        total[1] += float(area.group(1)) - macro_area
        total[2] += float(flops.group(1)) if flops else 0.0
    if not units:
        sys.exit(f"FAIL synth: no unit statistics in {stat_path}")
    return units


def number_of(word):
    value = float(word)
    if not math.isfinite(value):
        raise ValueError
    return value


def show_path(build, label, path):
    slack, depth, start, end, through = path
    print(f"timing {build}: {label} slack {slack:.1f} ps, {depth} cells, "
          f"from {start} to {end}, through {through}")


def main():
    unit_name = sys.argv[2]
    build = sys.argv[1] if unit_name == "nhn_top" else f"{sys.argv[1]} {unit_name}"
    config = pathlib.Path(sys.argv[3]).read_text()
    report_path = pathlib.Path(sys.argv[4])
    stat_path = pathlib.Path(sys.argv[5])
    if not report_path.exists():
        sys.exit(f"FAIL synth {build}: no report at {report_path}")
    if not stat_path.exists():
        sys.exit(f"FAIL synth {build}: no synthesis statistics at {stat_path}")

    figures = {}
    macros = {}
    sf_macros = {}
    units = []
    paths = []
    unit_paths = {}
    for number, line in enumerate(report_path.read_text().splitlines(), start=1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] in ("macro", "sf_macro") and len(words) == 3:
                kinds = macros if words[0] == "macro" else sf_macros
                kinds[words[1]] = int(words[2])
            elif words[0] == "unit" and len(words) == 4:
                units.append((words[1], number_of(words[2]), int(words[3])))
            elif words[0] == "path" and len(words) == 7:
                path = (number_of(words[2]), int(words[3]), words[4], words[5], words[6])
                if words[1].isdigit():
                    paths.append((words[1], path))
                else:
                    unit_paths[words[1]] = path
            elif words[0] in SECTIONS and len(words) == 2 and words[0] not in figures:
                figures[words[0]] = number_of(words[1])
            else:
                raise ValueError
        except ValueError:
            sys.exit(f"FAIL synth {build}: line {number} of {report_path} is not understood: "
                     f"{line.strip()}")

    missing = [name for name in SECTIONS if name not in figures]
    if not paths:
        missing.append("worst paths")
    if figures.get("failing_endpoints", 0) > 0 and not units:
        missing.append("failing endpoints by unit")
    if any(unit not in unit_paths for unit, _, _ in units):
        missing.append("worst path of every failing unit")
    if missing:
        sys.exit(f"FAIL synth {build}: report lacks {', '.join(missing)}")

    if figures["registers"] == 0 or figures["clocked_registers"] < figures["registers"]:
        sys.exit(f"FAIL synth {build}: {int(figures['clocked_registers'])} of "
                 f"{int(figures['registers'])} registers are on the clock")

    # snoop-filter storage from the macros placed under the array
    tracked = config_value(config, "SfSets") * config_value(config, "SfWays")
    sf_bits = 0
    for name, count in sf_macros.items():
        shape = MACRO_SHAPE.match(name)
        if not shape:
            sys.exit(f"FAIL synth {build}: snoop-filter macro {name} has no size in its name")
        sf_bits += count * int(shape.group(1)) * int(shape.group(2))
    sf_held = unit_name in ("nhn_top", "nhn_req_pipe")
    if sf_held and sf_bits == 0:
        sys.exit(f"FAIL synth {build}: no snoop-filter macro in the netlist")
    per_line = sf_bits / tracked

    kinds = ", ".join(f"{count} {name}" for name, count in sorted(macros.items()))
    print(f"synth {build}: {int(figures['cells'])} standard cells, "
          f"{figures['std_area']:.1f} um^2")
    print(f"synth {build}: {int(figures['macros'])} macros, {figures['macro_area']:.1f} um^2 "
          f"({kinds})")
    if sf_held:
        print(f"synth {build}: snoop filter {sf_bits} bits in macros for {tracked} tracked lines")
        print(f"TARGET {build} sf_bits_per_line_synth {per_line:.2f} 40")
    else:
        print(f"synth {build}: the snoop filter is outside {unit_name}, so its bits are not counted")
    units_area = unit_areas(stat_path, unit_name)
    for unit, (cells, area, flop_area) in sorted(units_area.items(), key=lambda item: -item[1][1]):
        print(f"area {build}: unit {unit} {cells} cells, {area:.1f} um^2, "
              f"{100.0 * flop_area / max(area, 1.0):.0f}% of it in flops")

    print(f"timing {build}: period {figures['period']:.0f} ps less a wire allowance of "
          f"{figures['wire_allowance']:.0f} ps, slow corner, before placement, "
          f"{int(figures['buffers'])} buffers added on high-fanout nets")
    print(f"timing {build}: {int(figures['registers'])} registers, all on core_clock")
    print(f"timing {build}: WNS {figures['wns']:.1f} ps, TNS {figures['tns']:.1f} ps, "
          f"{int(figures['failing_endpoints'])} failing endpoints, worst register to register "
          f"{figures['wns_internal']:.1f} ps")
    for unit, slack, count in sorted(units, key=lambda item: item[1]):
        print(f"timing {build}: unit {unit} worst {slack:.1f} ps, {count} failing endpoints")
        show_path(build, f"into {unit}", unit_paths.get(unit))
    for label, path in paths:
        show_path(build, f"path {label}", path)

    failed = []
    if sf_held and per_line > 40:
        failed.append("snoop-filter storage above 40 bits per tracked line")

    # setup with the wire allowance
    if figures["wns"] < 0 or figures["tns"] < 0 or figures["failing_endpoints"] > 0:
        failed.append(f"worst setup slack {figures['wns']:.1f} ps with the wire allowance of "
                      f"{figures['wire_allowance']:.0f} ps, "
                      f"{int(figures['failing_endpoints'])} failing endpoints")
    if failed:
        sys.exit(f"FAIL synth {build}: {', '.join(failed)}")
    print(f"synth {build} passed")


if __name__ == "__main__":
    main()
