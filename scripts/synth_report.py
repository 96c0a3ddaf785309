#!/usr/bin/env python3
import pathlib
import re
import sys

# tracked lines per build: the snoop filter's sets times ways
TRACKED = {"large": 8192 * 16, "small": 2048 * 8}
MACRO = re.compile(r"^\s*fakeram7_(\d+)x(\d+)\s+\S+\s*\(", re.M)


def main():
    build, netlist, stat = sys.argv[1], pathlib.Path(sys.argv[2]), pathlib.Path(sys.argv[3])
    if not netlist.exists():
        sys.exit(f"FAIL synth: no netlist at {netlist}")
    bits = 0
    macros = 0
    for words, width in MACRO.findall(netlist.read_text()):
        bits += int(words) * int(width)
        macros += 1
    if macros == 0:
        sys.exit("FAIL synth: no snoop-filter macro in the netlist")
    per_line = bits / TRACKED[build]
    print(f"synth {build}: {macros} SF macros, {bits} bits")
    print(f"TARGET {build} sf_bits_per_line_synth {per_line:.2f} 40")
    if stat.exists():
        area = re.search(r"Chip area for (?:top )?module.*?:\s*([\d.]+)", stat.read_text())
        if area:
            print(f"synth {build}: chip area {area.group(1)} um^2")
    if per_line > 40:
        sys.exit("FAIL synth: snoop-filter storage above 40 bits per tracked line")


if __name__ == "__main__":
    main()
