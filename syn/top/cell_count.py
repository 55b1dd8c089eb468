#!/usr/bin/env python3
"""Count standard cells and macros under each instance of the top module of one or more netlists."""

import re
import sys
from collections import Counter, defaultdict

INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\]]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


def parse(paths):
    modules = defaultdict(list)
    for path in paths:
        current = None
        with open(path) as netlist:
            for line in netlist:
                if line.startswith("module "):
                    current = line.split()[1].split("(")[0]
                    continue
                if line.startswith("endmodule"):
                    current = None
                    continue
                match = INSTANCE.match(line)
                if current and match and match.group(1) not in KEYWORDS:
                    modules[current].append((match.group(1), match.group(2).lstrip("\\")))
    return modules


def leaves(modules, name, memo):
    if name not in memo:
        count = Counter()
        for cell_type, _ in modules[name]:
            if cell_type in modules:
                count.update(leaves(modules, cell_type, memo))
            else:
                count["macros" if cell_type.startswith("fake") else "cells"] += 1
        memo[name] = count
    return memo[name]


def main():
    top, netlists = sys.argv[1], sys.argv[2:]
    modules = parse(netlists)
    memo = {}
    total = leaves(modules, top, memo)
    glue = Counter()
    rows = []
    for cell_type, instance in modules[top]:
        if cell_type in modules:
            rows.append((instance, leaves(modules, cell_type, memo)))
        else:
            glue["macros" if cell_type.startswith("fake") else "cells"] += 1
    rows.sort()
    rows.append(("top-level glue", glue))
    rows.append(("total", total))
    print(f"{'instance':<24} {'cells':>10} {'macros':>7}")
    for instance, count in rows:
        print(f"{instance:<24} {count['cells']:>10} {count['macros']:>7}")


if __name__ == "__main__":
    main()
