import argparse
import concurrent.futures
import csv
import difflib
import os
import re
import shutil
import subprocess
import sys
import threading

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
COPY_ITEMS = ["rtl", "dv", "sw", "syn", "Makefile"]
OUTCOMES = {"killed-by-new-test", "equivalent-eqy", "waived", "open"}
BUILD_ERROR = re.compile(r"(Exiting due to \d+ error|error: |No rule to make target|Can't write file)")


class JobSlots:
    """Make job server tokens, so that mutants share the cores with the rest of the run."""

    def __init__(self):
        self.read_fd = self.write_fd = None
        self.lock = threading.Lock()
        self.own_free = True
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-auth=(\d+),(\d+)", flags)
        try:
            if fifo:
                self.read_fd = self.write_fd = os.open(fifo.group(1), os.O_RDWR)
            elif pipe:
                self.read_fd, self.write_fd = int(pipe.group(1)), int(pipe.group(2))
                os.fstat(self.read_fd)
                os.fstat(self.write_fd)
        except OSError:
            self.read_fd = self.write_fd = None

    # the runner's own job slot is used first, and every further mutant waits for a token
    def take(self):
        with self.lock:
            if self.own_free or self.read_fd is None:
                self.own_free = False
                return None
        return os.read(self.read_fd, 1)

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.write_fd, token)


def with_slot(slots, work, *args):
    token = slots.take()
    try:
        return work(*args)
    finally:
        slots.give(token)


def load_table(path):
    with open(path) as table:
        return list(csv.DictReader(table, delimiter="\t"))


def load_outcomes(path):
    outcomes = {}
    if os.path.exists(path):
        with open(path) as table:
            for row in csv.DictReader(table, delimiter="\t"):
                if row["outcome"] not in OUTCOMES:
                    sys.exit(f"{row['id']}: unknown outcome '{row['outcome']}'")
                outcomes[row["id"]] = row
    return outcomes


def make_copy(copy, items):
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in items:
        source = os.path.join(ROOT, item)
        target = os.path.join(copy, item)
        if os.path.isdir(source):
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, target)


def normal(text):
    return " ".join(text.split())


def drawn_text(path):
    # the file as it was when the table was committed
    commit = subprocess.run(
        ["git", "log", "--diff-filter=A", "--format=%H", "--", "dv/mutants/mutants.tsv"],
        cwd=ROOT, capture_output=True, text=True).stdout.split()
    if not commit:
        return None
    shown = subprocess.run(["git", "show", f"{commit[-1]}:{path}"], cwd=ROOT,
                           capture_output=True, text=True)
    return shown.stdout.split("\n") if shown.returncode == 0 else None


# a drawn line is followed through later edits by a diff against the file as drawn
def locate(row, lines):
    number = int(row["line"]) - 1
    if number < len(lines) and normal(lines[number]) == normal(row["old"]):
        return number
    before = drawn_text(row["file"])
    if before is None:
        return None
    matcher = difflib.SequenceMatcher(None, [normal(line) for line in before],
                                      [normal(line) for line in lines], autojunk=False)
    for tag, old_start, old_end, new_start, _ in matcher.get_opcodes():
        if tag == "equal" and old_start <= number < old_end:
            moved = new_start + number - old_start
            if normal(lines[moved]) == normal(row["old"]):
                return moved
    return None


def apply_mutant(row, copy):
    path = os.path.join(copy, row["file"])
    lines = open(path).read().split("\n")
    number = locate(row, lines)
    if number is None:
        return False
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return True


# gold and gate are full rtl copies side by side, so the eqy scripts name gold/rtl and gate/rtl
def prove_one(row, setup, work, timeout):
    place = os.path.join(work, row["id"])
    make_copy(os.path.join(place, "gold"), ["rtl"])
    make_copy(os.path.join(place, "gate"), ["rtl"])
    if not apply_mutant(row, os.path.join(place, "gate")):
        return row["id"], "gone", ""
    log_path = os.path.join(place, "eqy.log")
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(
                ["eqy", "-f", "-j", "2", "-d", "work", os.path.join(ROOT, setup)],
                cwd=place, stdout=log, stderr=subprocess.STDOUT, timeout=timeout,
                env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return row["id"], "proof-timeout", log_path
    log = open(log_path, errors="replace").read()
    if result.returncode == 0 and "DONE (PASS" in log:
        return row["id"], "proved", log_path
    return row["id"], "proof-failed", log_path


def run_one(row, work, objcache, timeout):
    copy = os.path.join(work, row["id"])
    make_copy(copy, COPY_ITEMS)
    if not apply_mutant(row, copy):
        return row["id"], "gone", ""

    log_path = os.path.join(copy, "mutant.log")
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(
                ["make", row["test"], "BUILD=build", "JOBS=2", f"OBJCACHE_DIR={objcache}"],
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
    parser.add_argument("--outcomes", default=os.path.join(ROOT, "dv/mutants/outcome.tsv"))
    parser.add_argument("--units", default="", help="space-separated units whose share runs")
    parser.add_argument("--ids", default="", help="space-separated mutant ids to run")
    parser.add_argument("--work", default=os.path.join(ROOT, "build/mutants"))
    parser.add_argument("--parallel", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--eqy-work", default="", help="proof folder, beside --work by default")
    parser.add_argument("--objcache", default="", help="object cache, beside --work by default")
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    rows = load_table(args.table)
    units = set(args.units.split())
    if units:
        rows = [row for row in rows if row["unit"] in units]
    ids = set(args.ids.split())
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    outcomes = load_outcomes(args.outcomes)
    waivers = {key: row["reason"] for key, row in outcomes.items() if row["outcome"] == "waived"}
    if len(waivers) > 2:
        sys.exit("at most two mutants may be waived")
    for key, row in outcomes.items():
        if row["outcome"] in ("waived", "open") and not row["reason"].strip():
            sys.exit(f"{key}: a {row['outcome']} mutant needs a reason")
    proofs = {key: row["evidence"] for key, row in outcomes.items()
              if row["outcome"] == "equivalent-eqy"}
    eqy_work = args.eqy_work or os.path.join(os.path.dirname(os.path.abspath(args.work)), "eqy")
    # the copies compile into the object cache of the tree they were taken from
    objcache = args.objcache or os.path.join(os.path.dirname(os.path.abspath(args.work)), "objcache")

    os.makedirs(args.work, exist_ok=True)
    os.makedirs(eqy_work, exist_ok=True)
    outcome = {}
    slots = JobSlots()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        jobs = []
        for row in rows:
            if row["id"] in proofs:
                jobs.append(pool.submit(with_slot, slots, prove_one, row, proofs[row["id"]], eqy_work,
                                        args.timeout))
            else:
                jobs.append(pool.submit(with_slot, slots, run_one, row, args.work, objcache,
                                        args.timeout))
        for job in concurrent.futures.as_completed(jobs):
            mutant, state, log = job.result()
            outcome[mutant] = state
            print(f"mutant {mutant} {state}", flush=True)

    failed = 0
    killed = 0
    proved = 0
    known = 0
    for row in rows:
        state = outcome[row["id"]]
        planned = outcomes.get(row["id"], {}).get("outcome", "")
        if state == "killed":
            killed += 1
        elif state == "proved":
            proved += 1
            print(f"mutant {row['id']} equivalent: {proofs[row['id']]}")
        elif state == "survived" and planned == "waived":
            print(f"mutant {row['id']} waived: {waivers[row['id']]}")
        elif state == "survived" and planned == "open":
            known += 1
            print(f"KNOWN mutant {row['id']} open: {outcomes[row['id']]['reason']}")
        else:
            failed += 1
            print(f"MUTANT {row['id']} {state}: {row['file']}:{row['line']} "
                  f"'{row['old']}' -> '{row['new']}' ({row['test']})")
    print(f"mutants run={len(rows)} killed={killed} proved={proved} known={known} "
          f"not_killed={failed}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
