import re
import sys

# fixed operator list, the first that applies to a line is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?=[a-z(])", ""),
]

TESTS = {"cell": "test-array", "seq_dual": "test-seq-dual"}

# ids continue from the first argument, 1 for a new table
first = int(sys.argv[1]) if len(sys.argv) > 1 else 1

for number, row in enumerate(sys.stdin, start=first):
    group, unit, path, line = row.rstrip("\n").split("\t")
    text = open(path).read().split("\n")[int(line) - 1]
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[: match.start()] + replacement + code[match.end():] + text[len(code):]
            break
    else:
        raise SystemExit(f"no operator applies to {path}:{line}")
    test = TESTS.get(unit, f"test-{unit}")
    print(f"M{number:02d}\t{group}\t{unit}\t{path}\t{line}\t{text.strip()}\t{new.strip()}\t{test}")
