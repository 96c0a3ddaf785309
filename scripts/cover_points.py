#!/usr/bin/env python3
"""Hits of the test plan's cover points in a merged Verilator coverage file."""

import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")


def main():
    counts = {}
    with open(sys.argv[1], encoding="latin-1") as handle:
        for raw in handle:
            match = POINT.match(raw.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if not fields.get("page", "").startswith("v_user"):
                continue
            name = fields.get("o", "?")
            counts[name] = counts.get(name, 0) + int(match.group(2))
    for name in sorted(counts):
        state = "hit" if counts[name] else "NOT HIT"
        print(f"COVER {name} {counts[name]} {state}")
    missed = sum(1 for count in counts.values() if count == 0)
    print(f"COVER points {len(counts) - missed} of {len(counts)} hit")
    return 1 if missed or not counts else 0


if __name__ == "__main__":
    sys.exit(main())
