import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
SHARED = {"fifo": "common", "ram": "common", "clock": "common", "sync": "common",
          "reset": "common", "cell": "array"}


def read_points(path, points=None, counted=True):
    points = defaultdict(int) if points is None else points
    with open(path, encoding="latin-1") as f:
        for line in f:
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if not fields.get("f", "").startswith("rtl/"):
                continue
            # one point per source location, summed over instances and parameter sets
            key = (fields["f"], int(fields["l"]), fields.get("n"), fields["t"], fields.get("o"),
                   fields.get("S", ""))
            points[key] += int(match.group(2)) if counted else 0
    return points


def span_lines(span):
    lines = []
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    rules = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a file, lines and a reason")
            rules.append(parts)
    return rules


def synthesis_off(path):
    lines, stack = set(), []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
            if directive:
                word, name = directive.groups()
                if word in ("ifdef", "ifndef"):
                    stack.append([name == "SYNTHESIS", word == "ifndef"])
                elif word == "else" and stack:
                    stack[-1][1] = not stack[-1][1]
                elif word == "elsif" and stack:
                    stack[-1] = [name == "SYNTHESIS", False]
                elif word == "endif" and stack:
                    stack.pop()
            if any(synthesis and negated for synthesis, negated in stack):
                lines.add(number)
    return lines


def excluded_lines(rules, files):
    excluded = defaultdict(set)
    for pattern, where, _ in rules:
        matched = [f for f in files if fnmatch.fnmatch(f, pattern)]
        if not matched:
            sys.exit(f"exclusion {pattern} {where} matches no instrumented file")
        for name in matched:
            if where == "SYNTHESIS":
                excluded[name] |= synthesis_off(name)
            elif where.startswith("/") and where.endswith("/"):
                with open(name) as f:
                    excluded[name] |= {number for number, text in enumerate(f, 1)
                                       if re.search(where[1:-1], text)}
            else:
                excluded[name] |= set(span_lines(where))
    return excluded


def unit_of(path):
    word = os.path.basename(path)[:-3].split("_")[1]
    return SHARED.get(word, word)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def plan_points(plan_path, top_log):
    text = open(plan_path).read() if os.path.exists(plan_path) else ""
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n-+\n|\Z)", text, re.M | re.S)
    table = section.group(1) if section else ""
    rows = re.findall(r"^   \* - (.+?)\n     - (.+?)$", table, re.M)[1:]
    if top_log is None:
        return rows, None
    results = {name: result for result, name in
               re.findall(r"^(PASS|FAIL|XFAIL|XPASS) (\w+)(?=:| \(|$)", open(top_log).read(), re.M)}
    outcome = {}
    for point, cases in rows:
        names = re.findall(r"``([\w*]+)``", cases)
        found = [case for name in names for case in results if fnmatch.fnmatch(case, name)]
        missing = [case for case in found if results[case] not in ("PASS", "XPASS")]
        # a point is hit when every case it names has passed
        if cases.startswith("every case except"):
            found = [case for case in results if case not in found]
            missing = [case for case in found if results[case] not in ("PASS", "XPASS")]
        outcome[point] = missing if found else ["no case ran"]
    return rows, outcome


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--top-log", default="none")
    parser.add_argument("--uncovered", required=True)
    args = parser.parse_args()

    # the points run only lists locations, its counts come from evaluation at time zero
    points = read_points(args.points, read_points(args.data), counted=False)
    files = sorted({key[0] for key in points})
    if not files:
        print("FAIL coverage: no RTL coverage points in the data")
        return 1
    excluded = excluded_lines(read_exclusions(args.exclusions), files)

    line_count = defaultdict(int)
    arms = {}
    user = {}
    for (name, line, column, kind, label, span), count in points.items():
        if kind == "user":
            user[(name, line, label)] = count
            continue
        if line in excluded[name]:
            continue
        for number in span_lines(span):
            if number not in excluded[name]:
                line_count[(name, number)] = max(line_count[(name, number)], count)
        if kind == "branch" or label in ARMS:
            arms[(name, line, column, label)] = count

    figures = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_count.items():
        for group in (unit_of(name), "total"):
            figures[group][0] += count > 0
            figures[group][1] += 1
    for (name, *_), count in arms.items():
        for group in (unit_of(name), "total"):
            figures[group][2] += count > 0
            figures[group][3] += 1

    print(f"{'unit':<8} {'lines':>16} {'branches':>16}")
    for group in sorted(figures, key=lambda g: (g == "total", g)):
        line_hit, line_total, arm_hit, arm_total = figures[group]
        print(f"{group:<8} {percent(line_hit, line_total):6.1f}% {line_hit:4}/{line_total:<4} "
              f"{percent(arm_hit, arm_total):6.1f}% {arm_hit:4}/{arm_total:<4}")

    areas = []
    for name in files:
        start = last = None
        for number in sorted(n for (file, n) in line_count if file == name) + [None]:
            if number is not None and line_count[(name, number)] == 0:
                start = number if start is None else start
                last = number
            elif start is not None:
                areas.append((name, start, last))
                start = None
    areas.sort(key=lambda a: (a[1] - a[2], a[0], a[1]))
    with open(args.uncovered, "w") as f:
        for name, first, last in areas:
            f.write(f"{name}:{first}-{last}\n")
        for (name, line, column, label), count in sorted(arms.items()):
            if count == 0:
                f.write(f"{name}:{line}:{column} {label} never taken\n")
    print("largest uncovered areas:")
    for name, first, last in areas[:10]:
        print(f"  {name}:{first}-{last}")
    never = defaultdict(int)
    for (name, *_), count in arms.items():
        never[name] += count == 0
    print("branch arms never taken:")
    for name in sorted((n for n in never if never[n]), key=lambda n: -never[n])[:10]:
        print(f"  {name} {never[name]}")

    status = 0
    line_hit, line_total, arm_hit, arm_total = figures["total"]
    if percent(line_hit, line_total) < TARGET or percent(arm_hit, arm_total) < TARGET:
        print(f"FAIL coverage: total below {TARGET:.0f}%")
        status = 1

    for (name, line, label), count in sorted(user.items()):
        print(f"cover {label} {name}:{line} hits={count}")
        if count == 0:
            print(f"FAIL coverage: cover point {label} never hit")
            status = 1
    if not user:
        print("cover: the RTL and unit testbenches contain no cover properties or covergroups")

    rows, outcome = plan_points(args.plan, None if args.top_log == "none" else args.top_log)
    if not rows:
        print("cover: the test plan lists no cover points")
    for point, _ in rows:
        if outcome is None:
            print(f"plan point not checked, top-level cases not run: {point}")
        elif not outcome[point]:
            print(f"plan point hit: {point}")
        else:
            print(f"FAIL coverage: plan point not hit: {point} ({', '.join(outcome[point][:4])})")
            status = 1
    if rows and outcome is None:
        status = 1

    print("PASS coverage" if status == 0 else "FAIL coverage")
    return status


if __name__ == "__main__":
    sys.exit(main())
