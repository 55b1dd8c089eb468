import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
COPY_ITEMS = ["rtl", "dv", "sw", "syn", "Makefile"]
BUILD_ERROR = re.compile(r"(Exiting due to \d+ error|error: |No rule to make target)")


def load_table(path):
    with open(path) as table:
        return list(csv.DictReader(table, delimiter="\t"))


def load_waivers(path):
    waivers = {}
    if os.path.exists(path):
        with open(path) as table:
            for row in csv.DictReader(table, delimiter="\t"):
                waivers[row["id"]] = row["reason"]
    return waivers


def run_one(row, work, timeout):
    copy = os.path.join(work, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in COPY_ITEMS:
        source = os.path.join(ROOT, item)
        target = os.path.join(copy, item)
        if os.path.isdir(source):
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, target)

    path = os.path.join(copy, row["file"])
    lines = open(path).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return row["id"], "gone", ""
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))

    log_path = os.path.join(copy, "mutant.log")
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(
                ["make", row["test"], "BUILD=build", "JOBS=2"],
                cwd=copy, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", log_path
    log = open(log_path, errors="replace").read()
    if code == 0:
        return row["id"], "survived", log_path
    if BUILD_ERROR.search(log) and "PASS" not in log and "FAIL" not in log:
        return row["id"], "no-build", log_path
    return row["id"], "killed", log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.tsv"))
    parser.add_argument("--waivers", default=os.path.join(ROOT, "dv/mutants/waivers.tsv"))
    parser.add_argument("--units", default="", help="space-separated units whose share runs")
    parser.add_argument("--work", default=os.path.join(ROOT, "build/mutants"))
    parser.add_argument("--parallel", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    rows = load_table(args.table)
    units = set(args.units.split())
    if units:
        rows = [row for row in rows if row["unit"] in units]
    waivers = load_waivers(args.waivers)
    if len(waivers) > 2:
        sys.exit("at most two mutants may be waived")

    os.makedirs(args.work, exist_ok=True)
    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        jobs = [pool.submit(run_one, row, args.work, args.timeout) for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            mutant, state, log = job.result()
            outcome[mutant] = state
            print(f"mutant {mutant} {state}", flush=True)

    failed = 0
    killed = 0
    for row in rows:
        state = outcome[row["id"]]
        if state == "killed":
            killed += 1
        elif state == "survived" and row["id"] in waivers:
            print(f"mutant {row['id']} waived: {waivers[row['id']]}")
        else:
            failed += 1
            print(f"MUTANT {row['id']} {state}: {row['file']}:{row['line']} "
                  f"'{row['old']}' -> '{row['new']}' ({row['test']})")
    print(f"mutants run={len(rows)} killed={killed} not_killed={failed}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
