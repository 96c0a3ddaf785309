#!/usr/bin/env python3
"""Line and branch coverage of the RTL from an lcov file written by verilator_coverage."""

import fnmatch
import sys


def load_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a file, a line range and a reason")
            pattern, lines, _reason = fields
            if "-" in lines:
                first, last = lines.split("-")
            else:
                first = last = lines
            rules.append((pattern, int(first), int(last), number))
    return rules


def excluded(rules, used, name, line):
    for pattern, first, last, number in rules:
        if fnmatch.fnmatch(name, pattern) and first <= line <= last:
            used.add(number)
            return True
    return False


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: coverage_report.py INFO EXCLUSIONS GOAL_PERCENT ROOT")
    info, exclusions, goal, root = sys.argv[1], sys.argv[2], float(sys.argv[3]), sys.argv[4]
    rules = load_exclusions(exclusions)

    files = {}
    name = None
    with open(info) as handle:
        for raw in handle:
            text = raw.strip()
            if text.startswith("SF:"):
                name = text[3:]
                if name.startswith(root):
                    name = name[len(root):].lstrip("/")
                files.setdefault(name, {"lines": {}, "branches": {}})
            elif text.startswith("DA:") and name:
                line, count = text[3:].split(",")[:2]
                lines = files[name]["lines"]
                lines[int(line)] = max(lines.get(int(line), 0), int(count))
            elif text.startswith("BRDA:") and name:
                line, block, branch, count = text[5:].split(",")
                key = (int(line), block, branch)
                hits = 0 if count == "-" else int(count)
                branches = files[name]["branches"]
                branches[key] = max(branches.get(key, 0), hits)

    total = {"lines": [0, 0], "branches": [0, 0], "excluded": 0}
    used = set()
    print(f"{'file':44} {'lines':>22} {'branches':>22}")
    for name in sorted(files):
        if not name.startswith("rtl/"):
            continue
        row = {}
        for kind in ("lines", "branches"):
            hit = found = 0
            for key, count in files[name][kind].items():
                line = key if kind == "lines" else key[0]
                if excluded(rules, used, name, line):
                    total["excluded"] += 1
                    continue
                found += 1
                hit += count > 0
            row[kind] = (hit, found)
            total[kind][0] += hit
            total[kind][1] += found
        cells = [f"{hit:6}/{found:<6} {percent(hit, found):6.1f}%"
                 for hit, found in (row["lines"], row["branches"])]
        print(f"{name:44} {cells[0]:>22} {cells[1]:>22}")

    failed = False
    for kind in ("lines", "branches"):
        hit, found = total[kind]
        figure = percent(hit, found) if found else 0.0
        verdict = "met" if figure >= goal else "NOT MET"
        print(f"COVERAGE {kind} {figure:.1f}% ({hit} of {found}), goal {goal:.0f}% {verdict}")
        failed |= figure < goal
    print(f"COVERAGE excluded points {total['excluded']}")
    for pattern, first, last, number in rules:
        if number not in used:
            print(f"COVERAGE exclusion on line {number} ({pattern} {first}-{last}) matches no point,"
                  " so it is stale")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
