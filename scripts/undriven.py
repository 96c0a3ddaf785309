#!/usr/bin/env python3
import re
import sys

# read_slang drives a variable that has no driver with its x default through a $buf,
# which check cannot see, so such buffers are reported here.
X_CONST = re.compile(r"\d+'[01xz]*x[01xz]*")

problems = []
for path in sys.argv[1:]:
    module = None
    cell_type = None
    source = None
    with open(path) as rtlil:
        for line in rtlil:
            words = line.split()
            if not words:
                continue
            if words[0] == "module":
                module = words[1]
            elif words[0] == "cell":
                cell_type = words[1]
                source = None
            elif words[0] == "end":
                cell_type = None
            elif words[0] == "connect" and cell_type == "$buf":
                if words[1] == "\\A" and X_CONST.search(line):
                    source = True
                elif words[1] == "\\Y" and source:
                    problems.append(f"{module}: {' '.join(words[2:])} has no driver")
            elif words[0] == "connect" and cell_type is None and len(words) >= 3:
                if X_CONST.fullmatch(words[-1]):
                    problems.append(f"{module}: {words[1]} is tied to x")

for problem in problems:
    print(f"undriven {problem}")
if problems:
    print(f"{len(problems)} undriven nets")
    sys.exit(1)
