#!/usr/bin/env python3
"""Line and branch coverage of the RTL from an lcov file written by verilator_coverage."""

import os
import sys


def load_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if text.startswith("|"):
                if not rules:
                    sys.exit(f"{path}:{number}: a quoted line comes before any exclusion")
                rules[-1]["quoted"].append(text[1:].strip())
                continue
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a file, a line range and a reason")
            name, lines, _reason = fields
            first, _, last = lines.partition("-")
            if (not first.isdigit() or not (last or first).isdigit()
                    or int(last or first) < int(first)):
                sys.exit(f"{path}:{number}: {lines} is not a line or a range of lines")
            rules.append({"name": name, "first": int(first), "last": int(last or first),
                          "number": number, "quoted": []})
    return rules


def find_block(source, quoted):
    return [start + 1 for start in range(len(source) - len(quoted) + 1)
            if source[start:start + len(quoted)] == quoted]


def anchor(rule, root):
    # an exclusion holds only while its lines read as quoted, so that it never drifts onto
    # other code when the file changes
    where = f"{rule['name']} {rule['first']}-{rule['last']}"
    count = rule["last"] - rule["first"] + 1
    if len(rule["quoted"]) != count:
        return f"quotes {len(rule['quoted'])} lines where {where} has {count}"
    try:
        with open(os.path.join(root, rule["name"])) as handle:
            source = [line.strip() for line in handle.read().splitlines()]
    except OSError:
        return f"names {rule['name']}, which cannot be read"
    current = source[rule["first"] - 1:rule["last"]]
    if current == rule["quoted"]:
        return None
    found = find_block(source, rule["quoted"])
    if found:
        places = ", ".join(f"{start}-{start + count - 1}" for start in found)
        return f"no longer matches {where}, whose lines are now at {places}"
    for offset, quoted in enumerate(rule["quoted"]):
        if offset >= len(current) or current[offset] != quoted:
            break
    reads = current[offset] if offset < len(current) else "past the end of the file"
    return (f"no longer matches {where}, and its lines are nowhere in the file "
            f"(line {rule['first'] + offset} reads: {reads})")


def excluded(rules, used, name, line):
    for rule in rules:
        if rule["name"] == name and rule["first"] <= line <= rule["last"]:
            used.add(rule["number"])
            return True
    return False


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def anchored(exclusions, root):
    rules = []
    mismatched = []
    for rule in load_exclusions(exclusions):
        problem = anchor(rule, root)
        if problem:
            print(f"COVERAGE exclusion on line {rule['number']} {problem}, so it excludes nothing")
            mismatched.append(rule)
        else:
            rules.append(rule)
    return rules, mismatched


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "--anchors":
        return 1 if anchored(sys.argv[2], sys.argv[3])[1] else 0
    if len(sys.argv) != 5:
        sys.exit("usage: coverage_report.py INFO EXCLUSIONS GOAL_PERCENT ROOT\n"
                 "       coverage_report.py --anchors EXCLUSIONS ROOT")
    info, exclusions, goal, root = sys.argv[1], sys.argv[2], float(sys.argv[3]), sys.argv[4]
    rules, mismatched = anchored(exclusions, root)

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
    for rule in rules:
        if rule["number"] not in used:
            print(f"COVERAGE exclusion on line {rule['number']} ({rule['name']} {rule['first']}-"
                  f"{rule['last']}) matches no point, so it is stale")
            failed = True
    failed |= bool(mismatched)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
