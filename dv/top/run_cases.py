import argparse
import concurrent.futures
import json
import os
import re
import subprocess
import sys
import zlib

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import mar_case  # noqa: E402
import sched_model  # noqa: E402

MEASURE = re.compile(r"^(util|decision_latency|reset_probe) .*$", re.M)


def load_xfail(path):
    known = {}
    if os.path.exists(path):
        with open(path) as f:
            for line in f:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def run_case(sim, case_path, out_root, timeout):
    with open(case_path) as f:
        case = json.load(f)
    name = case["name"]
    out_dir = os.path.join(out_root, name)
    try:
        meta = mar_case.expand(case, out_dir)
    except Exception as error:  # a case that cannot be expanded fails
        return name, False, f"expansion failed: {error}", ""
    seed = zlib.crc32(name.encode()) & 0x7FFFFFFF
    command = [sim, f"+case_dir={out_dir}", f"+name={name}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return name, False, f"simulation exceeded {timeout} s", ""
    log = result.stdout + result.stderr
    with open(os.path.join(out_dir, "sim.log"), "w") as f:
        f.write(log)
    measures = "\n".join(m.group(0) for m in MEASURE.finditer(log))
    passed = result.returncode == 0 and re.search(rf"^PASS test={re.escape(name)} ", log, re.M) is not None
    if not passed:
        reasons = [line for line in log.splitlines() if "Error" in line or "FAIL" in line or "mismatch" in line]
        return name, False, "; ".join(reasons[:4]) or f"exit code {result.returncode}", measures
    if meta.get("sched_check"):
        problems = sched_model.check_trace(os.path.join(out_dir, "trace.txt"), meta)
        if problems:
            return name, False, "schedule: " + "; ".join(problems[:4]), measures
    return name, True, "", measures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--xfail", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    paths = sorted(os.path.join(args.cases, f) for f in os.listdir(args.cases) if f.endswith(".json"))
    if args.names:
        paths = [p for p in paths if os.path.basename(p)[:-5] in args.names]
    if not paths:
        print("FAIL no cases found")
        return 1
    known = load_xfail(args.xfail)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_case, args.sim, p, args.out, args.timeout) for p in paths]
        for future in futures:
            name, passed, reason, measures = future.result()
            if measures:
                print(measures)
            if passed:
                print(f"XPASS {name} (listed in xfail)" if name in known else f"PASS {name}")
            elif name in known:
                print(f"XFAIL {name}: {known[name]}")
            else:
                failed += 1
                print(f"FAIL {name}: {reason}")
            sys.stdout.flush()
    print(f"{'PASS' if failed == 0 else 'FAIL'} test-top cases={len(paths)} failed={failed}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
