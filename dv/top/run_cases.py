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

MEASURE = re.compile(r"^(util|decision_latency|reset_probe|idle|qchannel) .*$", re.M)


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


def read_trace(path):
    """Events of trace.txt as (kind, cycle, fields) in file order."""
    events = []
    with open(path) as f:
        for line in f:
            parts = line.split()
            if len(parts) >= 2 and parts[1].isdigit():
                events.append((parts[0], int(parts[1]), parts[2:]))
    return events


def tile_gaps(events, meta):
    """Cycles from the last k-step of each GEMM to the first k-step of the next, in dispatch order."""
    starts = [cycle for kind, cycle, _ in events if kind == "tile_start"]
    ends = [cycle for kind, cycle, _ in events if kind == "tile_end"]
    if not starts or not ends:
        return None, "trace.txt has no tile_start or tile_end events"
    pending = {int(ctx): list(gemms) for ctx, gemms in meta["gemm_tiles"].items()}
    order = []
    for kind, _, fields in events:
        if kind == "dispatch" and pending.get(int(fields[0])):
            order.append(pending[int(fields[0])].pop(0)[0])
    expected = sum(order)
    if len(starts) != expected or len(ends) != expected or len(order) != sum(len(g) for g in
                                                                             meta["gemm_tiles"].values()):
        return None, (f"trace has {len(starts)} tile starts, {len(ends)} tile ends and {len(order)} GEMM "
                      f"dispatches, the model expects {expected} tiles")
    gaps = []
    last = 0
    for count in order[:-1]:
        last += count
        gaps.append(starts[last] - ends[last - 1])
    return gaps, ""


def utilization(events, name, macs, macs_per_cycle):
    doorbells = [cycle for kind, cycle, _ in events if kind == "doorbell"]
    records = [cycle for kind, cycle, _ in events if kind == "record"]
    if not doorbells or not records:
        return None, "trace.txt has no doorbell or no record"
    cycles = max(records) - min(doorbells)
    ideal = macs / macs_per_cycle
    return (f"util test={name} value={ideal / max(cycles, 1):.3f} target=none cycles={cycles} "
            f"ideal={int(ideal)}"), ""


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
        summary = os.path.join(out_dir, "sched.txt")
        if os.path.exists(summary):
            with open(summary) as f:
                found = [line.strip() for line in f if line.startswith(("preempt", "idle"))]
            measures = "\n".join(filter(None, [measures] + found))
    if meta.get("max_tile_gap") or meta.get("util_report") or meta.get("report_tile_gap"):
        events = read_trace(os.path.join(out_dir, "trace.txt"))
    if meta.get("util_report"):
        macs = sum(mac for gemms in meta["gemm_tiles"].values() for _, mac in gemms)
        line, problem = utilization(events, name, macs, meta["util_report"])
        if problem:
            return name, False, problem, measures
        measures = "\n".join(filter(None, [measures, line]))
    if meta.get("report_tile_gap") and not meta.get("max_tile_gap"):
        # a figure without a target, because the bound of the specification applies to preemption only
        gaps, problem = tile_gaps(events, meta)
        if problem:
            return name, False, "tile gap: " + problem, measures
        measures = "\n".join(filter(None, [measures, f"tile_gap test={name} max={max(gaps, default=0)} "
                                                      f"target=none gaps={','.join(map(str, gaps))}"]))
    if meta.get("max_tile_gap"):
        gaps, problem = tile_gaps(events, meta)
        if problem:
            return name, False, "tile gap: " + problem, measures
        limit = meta["max_tile_gap"]
        measures = "\n".join(filter(None, [measures, f"tile_gap test={name} max={max(gaps, default=0)} "
                                                      f"target={limit} gaps={','.join(map(str, gaps))}"]))
        if max(gaps, default=0) > limit:
            return name, False, f"tile gap of {max(gaps)} cycles between GEMMs, limit {limit}", measures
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
