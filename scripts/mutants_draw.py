#!/usr/bin/env python3
import argparse
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants.tsv")
SEED = pathlib.Path("dv/mutants.seed")
COLUMNS = ["id", "file", "line", "unit", "kind", "ci", "old", "new", "test", "waiver"]

# units that the snoop-filter pipeline bench drives directly
PIPE_UNITS = {"req_pipe", "sf_decide", "sf_array", "sf_bank", "pipe_hazard"}
PIPE_TEST = "large sf_pipe/random 1"

OPERATORS = [
    ("eq", r"==", "!="),
    ("ne", r"!=", "=="),
    ("and", r"&&", "||"),
    ("or", r"\|\|", "&&"),
    ("bitand", r" & ", " | "),
    ("bitor", r" \| ", " & "),
    ("lt", r"(?<=[\w\)\]]) < (?=[\w\(])", " <= "),
    ("ge", r" >= ", " > "),
    ("plus", r" \+ 1\b", " - 1"),
    ("minus", r" - 1\b", " + 1"),
    ("bit", r"1'b1\b", "1'b0"),
    ("bit0", r"1'b0\b", "1'b1"),
    ("notdrop", r"!(?!=)", ""),
    ("qd", r"\b(\w+)_q\b(?!\s*<=)", r"\1_d"),
]

CONTROL = re.compile(
    r"\bif\b|\bcase\b|\?|valid|ready|busy|state|grant|done|stall|credit|count|ptr|act\b|"
    r"\bkind|full|empty|hit|pin|chain|replay|alloc|free|wake|_en\b|hold|block")
SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|function|"
    r"endfunction|task|endtask|genvar|logic|always|assign\s+\w+\s*=\s*'0;|end|begin|\)|\(|"
    r"for\s*\(|case|default:|unique)")


def body_lines(path):
    lines = path.read_text().splitlines()
    in_body = False
    macro_depth = 0
    for number, text in enumerate(lines, start=1):
        if not in_body:
            if text.strip().startswith(");"):
                in_body = True
            continue
        stripped = text.strip()
        # checker macros and their continuation lines are not design logic
        if "`NHN_" in text or macro_depth > 0:
            macro_depth += text.count("(") - text.count(")")
            macro_depth = max(macro_depth, 0)
            continue
        # lint sinks for unused fields carry no function
        if (not stripped or SKIP.match(stripped) or "$" in text or "rst_ni" in text
                or re.search(r"\bunused_", text)):
            continue
        code = text.split("//")[0]
        yield number, code.rstrip()


def applicable(code, source=""):
    found = []
    if DECLARATION.match(code):
        return found
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code) and mutate(code, (name, pattern, replacement), source) != code:
            found.append((name, pattern, replacement))
    return found


ASSIGN = re.compile(r"(<=|(?<![=!<>])=(?!=))")


DECLARATION = re.compile(r"^\s*\w+(::\w+)?\s*(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*;")


def mutate(code, choice, source=""):
    name, pattern, replacement = choice
    if name == "qd":
        # only a read is swapped, and only for a register whose next value has a name
        parts = ASSIGN.split(code, maxsplit=1)
        if len(parts) != 3:
            return code
        for match in re.finditer(r"\b(\w+)_q\b", parts[2]):
            own = rf"\b{match.group(1)}_d\b"
            if re.search(own, source) and not re.search(own, parts[0]):
                start, end = match.span()
                rhs = parts[2][:start] + match.group(1) + "_d" + parts[2][end:]
                return parts[0] + parts[1] + rhs
        return code
    return re.sub(pattern, replacement, code, count=1)


def default_test(unit):
    if unit in PIPE_UNITS:
        return PIPE_TEST, "yes"
    top_list = pathlib.Path("dv/tb/tests.list")
    if top_list.exists():
        for row in top_list.read_text().splitlines():
            if row.strip() and not row.startswith("#"):
                return row.strip(), "no"
    return "-", "no"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", action="store_true",
                        help="append rows to an existing table instead of refusing")
    parser.add_argument("--files", nargs="+", default=[],
                        help="draw only from these files, for a unit's share when it lands")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        if not args.add:
            sys.exit(f"{TABLE} exists: rows are only added, with --add")
        existing = [row.split("\t") for row in TABLE.read_text().splitlines()[1:] if row]
    taken = {(row[1], row[2]) for row in existing}

    candidates = {}
    sources = {}
    for path in sorted(pathlib.Path("rtl/core").glob("*.sv")):
        if args.files and str(path) not in args.files:
            continue
        sources[str(path)] = path.read_text()
        for number, code in body_lines(path):
            if (str(path), str(number)) in taken or not applicable(code, sources[str(path)]):
                continue
            candidates[f"{path}:{number}"] = code
    if not candidates:
        sys.exit("no candidate lines in rtl/core")

    shuffled = subprocess.run(
        ["shuf", f"--random-source={SEED}"], input="\n".join(sorted(candidates)) + "\n",
        capture_output=True, text=True, check=True).stdout.split()

    files = {key.split(":")[0] for key in candidates}
    per_file = max(3, -(-args.count // len(files)) + 1)
    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    used = {}
    rows = []
    next_id = len(existing) + 1
    for key in shuffled:
        path, number = key.split(":")
        code = candidates[key]
        kind = "control" if CONTROL.search(code) else "data"
        if want[kind] == 0 or used.get(path, 0) >= per_file:
            continue
        choices = applicable(code, sources[path])
        choice = choices[(next_id - 1) % len(choices)]
        new = mutate(code, choice, sources[path])
        if new == code:
            continue
        unit = pathlib.Path(path).stem.removeprefix("nhn_")
        test, ci = default_test(unit)
        rows.append([f"M{next_id:02d}", path, number, unit, kind, ci, code.strip(), new.strip(),
                     test, "-"])
        want[kind] -= 1
        used[path] = used.get(path, 0) + 1
        next_id += 1
        if not any(want.values()):
            break

    if any(want.values()):
        print(f"warning: only {len(rows)} of {args.count} rows could be drawn", file=sys.stderr)
    with TABLE.open("a" if existing else "w") as table:
        if not existing:
            table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
    print(f"{len(rows)} rows written to {TABLE}")


if __name__ == "__main__":
    main()
