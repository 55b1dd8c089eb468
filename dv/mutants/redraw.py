import argparse
import csv
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)

import run  # noqa: E402

FIELDS = ["id", "class", "unit", "file", "line", "old", "new", "test"]
CANDIDATE = re.compile(r"(==|!=|&&|\|\||1.b[01]| < | > | \+ | - | & | \| |![a-z(])")


# the same line rule as draw.sh
def candidates(unit):
    rows = []
    names = [f"rtl/mar_{unit}.sv"] + sorted(
        f"rtl/{name}" for name in os.listdir(os.path.join(ROOT, "rtl"))
        if name.startswith(f"mar_{unit}_") and name.endswith(".sv"))
    for path in names:
        full = os.path.join(ROOT, path)
        if not os.path.exists(full):
            continue
        skip = False
        for number, text in enumerate(open(full).read().split("\n"), start=1):
            if "`ifndef SYNTHESIS" in text:
                skip = True
            if "`endif" in text:
                skip = False
            code = text.split("//")[0]
            if skip or not code.strip():
                continue
            if CANDIDATE.search(code):
                rows.append(f"{unit}\t{path}\t{number}")
    return rows


def shuffle_pick(pool, seed, count):
    # the list goes on stdin, so the seed stream is a file of the repeated seed
    source = os.path.join(ROOT, "build", "redraw_seed")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "w") as f:
        f.write((seed + "\n") * 4096)
    return subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                          input="\n".join(pool) + "\n", capture_output=True, text=True,
                          check=True).stdout.split("\n")[:count]


# a unit whose RTL is new draws its share once, and the rows are appended
def add_rows(unit, count, seed):
    table_path = os.path.join(ROOT, "dv/mutants/mutants.tsv")
    rows = run.load_table(table_path)
    if any(row["unit"] == unit for row in rows):
        sys.exit(f"{unit} already has rows; later draws only add rows for new units")
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(unit) if tuple(c.split("\t")[1:]) not in taken]
    if len(pool) < count:
        sys.exit(f"{unit} has {len(pool)} candidate lines")
    next_id = max(int(row["id"][1:]) for row in rows) + 1
    picks = shuffle_pick(pool, f"{seed}-{unit}", count)
    operated = subprocess.run([sys.executable, os.path.join(HERE, "operator.py"), str(next_id)],
                              input="".join(f"control\t{pick}\n" for pick in picks),
                              capture_output=True, text=True, cwd=ROOT, check=True).stdout
    with open(table_path, "a") as f:
        f.write(operated)
    for line in operated.strip().split("\n"):
        print("added " + " ".join(line.split("\t")[:5]))
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default=os.environ.get("SEED", "20261220"))
    parser.add_argument("--add-unit", default="", help="a unit whose first share of rows is drawn")
    parser.add_argument("--count", type=int, default=0, help="rows to draw with --add-unit")
    args = parser.parse_args()
    if args.add_unit:
        return add_rows(args.add_unit, args.count, args.seed)
    table_path = os.path.join(ROOT, "dv/mutants/mutants.tsv")
    retired_path = os.path.join(ROOT, "dv/mutants/retired.tsv")
    outcome_path = os.path.join(ROOT, "dv/mutants/outcome.tsv")
    rows = run.load_table(table_path)

    gone = []
    for row in rows:
        lines = open(os.path.join(ROOT, row["file"])).read().split("\n")
        if run.locate(row, lines) is None:
            gone.append(row)
    if not gone:
        print("no drawn line is gone")
        return 0

    kept = [row for row in rows if row not in gone]
    taken = {(row["file"], row["line"]) for row in kept}
    next_id = max(int(row["id"][1:]) for row in rows) + 1
    added = []
    for row in gone:
        pool = [c for c in candidates(row["unit"]) if tuple(c.split("\t")[1:]) not in taken]
        seed = f"{args.seed}-{row['id']}"
        # the list goes on stdin, so the seed stream is a file of the repeated seed
        source = os.path.join(ROOT, "build", "redraw_seed")
        os.makedirs(os.path.dirname(source), exist_ok=True)
        with open(source, "w") as f:
            f.write((seed + "\n") * 4096)
        pick = subprocess.run(["shuf", "-n", "1", f"--random-source={source}"], input="\n".join(pool) + "\n",
                              capture_output=True, text=True, check=True).stdout.strip()
        operated = subprocess.run([sys.executable, os.path.join(HERE, "operator.py"), str(next_id)],
                                  input=f"{row['class']}\t{pick}\n", capture_output=True, text=True,
                                  cwd=ROOT, check=True).stdout.strip()
        fields = dict(zip(FIELDS, operated.split("\t")))
        added.append(fields)
        taken.add((fields["file"], fields["line"]))
        next_id += 1

    with open(table_path, "w", newline="") as f:
        writer = csv.DictWriter(f, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(kept + added)
    new_retired = not os.path.exists(retired_path)
    with open(retired_path, "a", newline="") as f:
        writer = csv.DictWriter(f, fieldnames=FIELDS + ["reason", "replaced_by"], delimiter="\t",
                                lineterminator="\n")
        if new_retired:
            writer.writeheader()
        for row, new in zip(gone, added):
            writer.writerow(dict(row, reason="line gone", replaced_by=new["id"]))
    if os.path.exists(outcome_path):
        gone_ids = {row["id"] for row in gone}
        lines = open(outcome_path).read().split("\n")
        kept_lines = [line for line in lines if line.split("\t")[0] not in gone_ids]
        open(outcome_path, "w").write("\n".join(kept_lines))
    for row, new in zip(gone, added):
        print(f"{row['id']} line gone, replaced by {new['id']} {new['file']}:{new['line']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
