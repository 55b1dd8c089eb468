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
sys.path.insert(0, os.path.join(HERE, ".."))

import mar_case  # noqa: E402
import rand_check  # noqa: E402
import sched_model  # noqa: E402
import xfail  # noqa: E402

MEASURE = re.compile(r"^(util|decision_latency|reset_probe|idle|qchannel) .*$", re.M)
START = re.compile(r"^job_start test=\S+ .*kind=(\w+) .*from_tile_end=(\d+) from_last_condition=(\d+)", re.M)

# the specification's bound from the end of the running tile to the next job's first tile
START_BOUND = 64
# The specification states no separate bound within one context. The next GEMM's loads wait for
# the previous GEMM's store responses, so the testbench holds its first tile to the bound between
# contexts, counted from the last of its own conditions.
ONE_CTX_BOUND = 64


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


def read_error_lines(cfg_path):
    """Line ranges, end excluded, whose reads get an error response in the testbench's memory."""
    ranges = []
    if cfg_path is None or not os.path.exists(cfg_path):
        return ranges
    with open(cfg_path) as f:
        for line in f:
            parts = line.split()
            if len(parts) >= 4 and parts[0] == "error" and int(parts[3]):
                ranges.append((int(parts[1]) // sched_model.LINE, -(-int(parts[2]) // sched_model.LINE)))
    return ranges


def preempt_decisions(summary_path):
    """Decision of each preempting first tile, by context and cycle, from the discipline model."""
    found = {}
    if not os.path.exists(summary_path):
        return found
    with open(summary_path) as f:
        for line in f:
            parts = line.split()
            if parts[:1] == ["preempt"] and "decision" in parts:
                found[(int(parts[2]), int(parts[6]))] = int(parts[parts.index("decision") + 1])
    return found


def next_gemm(ctx, st, gemms, descriptors, unseen):
    """The context's first GEMM whose record has not been issued and that has tiles left."""
    for index in sorted(gemms.get(ctx, [])):
        if index >= st["issued"].get(ctx, 0) and (ctx, index) not in unseen and \
                st["started"].get((ctx, index), 0) < descriptors[(ctx, index)].tiles:
            return (ctx, index)
    return None


def job_starts(events, stim_path, first_read=False, cfg_path=None, preempts=None):
    """Every first tile of a job that follows another job's tile, with the cycles from the end of
    the running tile and from the last of its conditions: descriptor, first-tile operands, powered
    quadrants and the decision that made the context the next job. The descriptor is named at the
    first tile, because a GEMM retired after its dispatch (aborted, or failed on a read) issues its
    record and the next dispatch of its context then starts the descriptor behind it. With
    first_read the operands of a descriptor that has started no tile count from the first read of
    each line, because only its own context loads into its window, so a read repeated after the
    dispatch does not move the condition.

    A GEMM dispatched after the running tile that starts no tile holds the engine until it ends,
    so its end is a condition of the next job. A GEMM retired as DMA_ERROR ends at the first error
    response to a read of its operands or vectors, and a preempted one at the decision that the
    discipline model (preempts) found for the preemptor. A tile-less GEMM retired as SW_ABORT ends
    at the ABORT write of its context that came after its dispatch. A running GEMM retired as
    BUDGET_ABORT starts no further tile from its overrun, BUDGET cycles after its first tile in the
    dispatch, so an overrun before the next job's dispatch is a condition of that job as well."""
    descriptors, rings, settings = sched_model.parse_stimulus(stim_path)
    budgets = settings["overrun_budget"]
    offsets = sched_model.header_offsets()
    ctx_base, ctx_stride = offsets["MAR_CTX_BASE"], offsets["MAR_CTX_STRIDE"]
    # a descriptor skipped or failed at decode never reaches the array, although the next GEMM of
    # its context can be dispatched before its record
    unseen = {(int(fields[0]), int(fields[1])) for kind, _, fields in events
              if kind == "record" and int(fields[2]) in (sched_model.STATUS_DECODE_ERROR, sched_model.STATUS_SKIPPED)}
    # record status of every descriptor, per run between resets
    status = {}
    run = 0
    for kind, _, fields in events:
        if kind == "reset":
            run += 1
        elif kind == "record":
            status.setdefault((run, int(fields[0]), int(fields[1])), int(fields[2]))
    error_ranges = read_error_lines(cfg_path)
    preempts = preempts or {}
    gemms = {}
    for (ctx, index), desc in descriptors.items():
        if desc.type == sched_model.DESC_GEMM and desc.tiles > 0:
            gemms.setdefault(ctx, []).append(index)
    starts = []

    def reset_state():
        return {"job": None, "owner": None, "tile_end": None, "decision": {}, "beats": {}, "first_beats": {},
                "rise": {}, "ack": 0, "started": {}, "issued": {}, "first_read": first_read, "named": None,
                "error_beats": {}, "aborts": {}}

    st = reset_state()
    run = 0
    for kind, cycle, fields in events:
        if kind == "reset":
            st = reset_state()
            run += 1
        elif kind == "ar" and error_ranges:
            # every beat of a burst that touches an error range carries the error response
            first = int(fields[0]) // sched_model.LINE
            last = first + int(fields[1])
            if any(lo <= last and first < hi for lo, hi in error_ranges):
                for line in range(first, last + 1):
                    st["error_beats"].setdefault(line, [])
        elif kind == "decision" and fields:
            # a decision that names the context again does not make it the next job again
            named = None if fields[0] == "none" else int(fields[0])
            if named is not None and named != st["named"]:
                st["decision"][named] = cycle
            st["named"] = named
        elif kind == "write" and int(fields[0]) >= ctx_base and int(fields[1]) & 1:
            ctx, offset = divmod(int(fields[0]) - ctx_base, ctx_stride)
            if offset == offsets["MAR_CTX_ABORT"]:
                st["aborts"].setdefault(ctx, []).append(cycle)
        elif kind == "rbeat":
            st["beats"][int(fields[0])] = cycle
            st["first_beats"].setdefault(int(fields[0]), cycle)
            if int(fields[0]) in st["error_beats"]:
                st["error_beats"][int(fields[0])].append(cycle)
        elif kind == "pwr":
            ack = int(fields[1])
            for quad in range(4):
                if ack >> quad & 1 and not st["ack"] >> quad & 1:
                    st["rise"][quad] = cycle
            st["ack"] = ack
        elif kind == "record_issue":
            # records are issued in ring order, so the first ones of the context are issued
            ctx = int(fields[0])
            st["issued"][ctx] = st["issued"].get(ctx, 0) + 1
        elif kind == "dispatch":
            ctx = int(fields[0])
            held = st["job"] if st["job"] is not None and not st["job"]["started"] else None
            if held is not None and held.get("gemm") is not None and held["ctx"] != ctx:
                held = {"ctx": held["ctx"], "dispatch": held["dispatch"], "gemm": held["gemm"],
                        "status": status.get((run, *held["gemm"]))}
            else:
                held = None
            st["job"] = {"ctx": ctx, "key": None, "dispatch": cycle, "started": False,
                         "decision": st["decision"].get(ctx, cycle), "held": held,
                         "gemm": next_gemm(ctx, st, gemms, descriptors, unseen)}
        elif kind == "tile_start":
            job = st["job"]
            if job is not None and not job["started"] and job["dispatch"] < cycle:
                ctx = job["ctx"]
                job["key"] = next_gemm(ctx, st, gemms, descriptors, unseen)
                job["started"] = True
                job["first_tile"] = cycle
                job["tiles_before"] = st["started"].get(job["key"], 0)
                previous = st["owner"]
                if previous is not None and st["tile_end"] is not None and previous["key"] != job["key"]:
                    job["held_end"] = held_end(job, cycle, st, descriptors, preempts)
                    job["overrun"] = overrun_end(job, previous, status.get((run, *previous["key"]))
                                                 if previous["key"] else None, budgets, descriptors)
                    starts.append(measure_start(job, previous, cycle, st, descriptors, rings, settings))
                st["owner"] = job
            owner = st["owner"]
            if owner is not None and owner["key"] is not None:
                st["started"][owner["key"]] = st["started"].get(owner["key"], 0) + 1
        elif kind == "tile_end":
            st["tile_end"] = cycle
    return starts


def held_end(job, cycle, st, descriptors, preempts):
    """End of a GEMM that was dispatched before the job and started no tile, or None when the job
    followed no such GEMM or its end is not known, which leaves the job's own conditions alone."""
    held = job["held"]
    preempt = preempts.get((job["ctx"], cycle))
    if held is None:
        return preempt
    if held["status"] == sched_model.STATUS_DMA_ERROR:
        lines = descriptor_reads(descriptors[held["gemm"]])
        beats = [beat for line in lines for beat in st["error_beats"].get(line, [])
                 if held["dispatch"] < beat <= cycle]
        if beats:
            return min(beats)
    if held["status"] == sched_model.STATUS_SW_ABORT:
        # the trace shows the dispatch a few cycles late, and the write lands before the next dispatch
        writes = [write for write in st["aborts"].get(held["gemm"][0], [])
                  if held["dispatch"] - sched_model.ABORT_SLACK <= write <= job["dispatch"]]
        if writes:
            return min(writes)
    return preempt


def overrun_end(job, previous, status, budgets, descriptors):
    """Overrun of the running GEMM when it was retired as BUDGET_ABORT before the job's dispatch.
    A job that ran before this dispatch, resumed or with an earlier GEMM, has spent part of its
    budget already, and its overrun is not known, so it is left out."""
    budget = budgets.get(previous["ctx"])
    if status != sched_model.STATUS_BUDGET_ABORT or budget is None or previous.get("first_tile") is None or \
            previous.get("tiles_before"):
        return None
    ctx, index = previous["key"]
    earlier = descriptors.get((ctx, (index - 1) & 0xFFFF))
    if index and earlier is not None and not earlier.end_of_job:
        return None
    overrun = previous["first_tile"] + budget
    return overrun if overrun <= job["dispatch"] else None


def measure_start(job, previous, cycle, st, descriptors, rings, settings):
    ctx = job["ctx"]
    tile_end = st["tile_end"]
    base = max(tile_end, job["decision"])
    for end in (job.get("held_end"), job.get("overrun")):
        if end is not None:
            base = max(base, end)
    ready = base
    desc = descriptors.get(job["key"]) if job["key"] is not None else None
    lines = set()
    if desc is not None:
        index = job["key"][1]
        if ctx in rings:
            ring_base, log2 = rings[ctx]
            slot = ring_base + 128 * (index & ((1 << log2) - 1))
            lines |= set(range(slot // sched_model.LINE, (slot + 128) // sched_model.LINE))
        first = st["started"].get(job["key"], 0) == 0
        lines |= desc.first_tile_lines() if first else sched_model.operand_lines(desc)
        for quad in range(4):
            if desc.quads() >> quad & 1:
                ready = max(ready, st["rise"].get(quad, 0))
    beats = st["first_beats"] if st["first_read"] and st["started"].get(job["key"], 0) == 0 else st["beats"]
    for line in lines:
        ready = max(ready, beats.get(line, 0))
    # a release covered by the lead time is held to the bound from the tile end, unless it came
    # after that tile ended and so found nothing running
    strict = ctx in settings["standby"] and job["decision"] <= tile_end
    return {"ctx": ctx, "descriptor": job["key"][1] if job["key"] else -1, "first_tile": cycle,
            "tile_end": tile_end, "kind": "one_ctx" if previous["ctx"] == ctx else "ctx",
            "strict": strict, "from_tile_end": cycle - base, "from_last_condition": cycle - ready}


def descriptor_reads(desc):
    """Memory lines that a GEMM reads: both operands, and its bias and scale vectors when enabled."""
    f = desc.fields
    lines = sched_model.operand_lines(desc)
    for vector in ("bias", "scale"):
        if f.get(f"{vector}_en", 0):
            start = f.get(vector, 0)
            lines.update(range(start // sched_model.LINE, (start + 4 * f.get("n", 0) - 1) // sched_model.LINE + 1))
    return lines


def reads_after_abort(events, stim_path):
    """Read bursts issued after the record AW of a descriptor retired as SW_ABORT or BUDGET_ABORT
    that touch a line of that descriptor's operands or vectors. Records of a context are issued one
    at a time in ring order, so the n-th record issue of a context belongs to its n-th record. A
    reset starts a new run, whose reads of the same operands are its own."""
    descriptors, _, _ = sched_model.parse_stimulus(stim_path)
    aborted = (sched_model.STATUS_SW_ABORT, sched_model.STATUS_BUDGET_ABORT)
    runs = [[]]
    for event in events:
        if event[0] == "reset":
            runs.append([])
        else:
            runs[-1].append(event)
    problems = []
    for run in runs:
        issues, records, bursts, beats = {}, {}, [], 0
        for kind, cycle, fields in run:
            if kind == "record_issue":
                issues.setdefault(int(fields[0]), []).append(cycle)
            elif kind == "record":
                records.setdefault(int(fields[0]), []).append((int(fields[1]), int(fields[2])))
            elif kind == "ar":
                bursts.append((cycle, int(fields[0]), int(fields[1])))
            elif kind == "rbeat":
                beats += 1
        for ctx, done in sorted(records.items()):
            for (index, status), issued in zip(done, issues.get(ctx, [])):
                desc = descriptors.get((ctx, index))
                if status not in aborted or desc is None or desc.type != sched_model.DESC_GEMM:
                    continue
                if beats and not bursts:
                    return ["trace.txt has read beats but no AR handshakes, so reads after an abort cannot be checked"]
                lines = descriptor_reads(desc)
                for cycle, addr, length in bursts:
                    first = addr // sched_model.LINE
                    if cycle > issued and lines.intersection(range(first, first + length + 1)):
                        problems.append(f"cycle {cycle}: read of 0x{addr:x} (len {length}) of ctx {ctx} "
                                        f"descriptor {index}, {cycle - issued} cycles after the AW of its "
                                        f"record (status {status})")
    return problems


def check_starts(starts, name):
    lines = []
    problems = []
    for s in starts:
        lines.append(f"job_start test={name} ctx={s['ctx']} descriptor={s['descriptor']} first_tile={s['first_tile']} "
                     f"tile_end={s['tile_end']} kind={s['kind']} strict={int(s['strict'])} "
                     f"from_tile_end={s['from_tile_end']} from_last_condition={s['from_last_condition']}")
        if s["kind"] == "one_ctx":
            gap, bound, what = s["from_last_condition"], ONE_CTX_BOUND, "the last of its conditions in one context"
        elif s["strict"]:
            gap, bound, what = s["from_tile_end"], START_BOUND, "the running tile's end"
        else:
            gap, bound, what = s["from_last_condition"], START_BOUND, "the last of its conditions"
        if gap > bound:
            problems.append(f"cycle {s['first_tile']}: ctx {s['ctx']} first tile {gap} cycles after {what} "
                            f"(tile end {s['tile_end']}), above {bound}")
    return lines, problems


def start_range(starts, name, over):
    """Minimum and maximum of the start measures of one case, for a case that only reports them."""
    if not starts:
        return f"start_bound test={name} starts=0"
    tiles = [s["from_tile_end"] for s in starts]
    ready = [s["from_last_condition"] for s in starts]
    return (f"start_bound test={name} starts={len(starts)} from_tile_end_min={min(tiles)} "
            f"from_tile_end_max={max(tiles)} from_last_condition_min={min(ready)} "
            f"from_last_condition_max={max(ready)} above_bound={over} target=report")


def start_summary(results, names):
    """Minimum and maximum of both start measures over the logs of the cases run."""
    figures = {}
    for name in sorted(os.listdir(results)):
        if not name.endswith(".log") or (names and name[:-4] not in names):
            continue
        with open(os.path.join(results, name)) as f:
            for kind, from_tile, from_ready in START.findall(f.read()):
                figures.setdefault(kind, []).append((int(from_tile), int(from_ready)))
    out = []
    for kind in ("ctx", "one_ctx"):
        values = figures.get(kind, [])
        if not values:
            out.append(f"start_bound kind={kind} starts=0")
            continue
        tiles = [v[0] for v in values]
        ready = [v[1] for v in values]
        target = f"{START_BOUND}_from_tile_end_or_last_condition" if kind == "ctx" else \
            f"{ONE_CTX_BOUND}_from_last_condition"
        out.append(f"start_bound kind={kind} starts={len(values)} from_tile_end_min={min(tiles)} "
                   f"from_tile_end_max={max(tiles)} from_last_condition_min={min(ready)} "
                   f"from_last_condition_max={max(ready)} target={target}")
    return out


def utilization(events, name, macs, macs_per_cycle):
    doorbells = [cycle for kind, cycle, _ in events if kind == "doorbell"]
    records = [cycle for kind, cycle, _ in events if kind == "record"]
    if not doorbells or not records:
        return None, "trace.txt has no doorbell or no record"
    cycles = max(records) - min(doorbells)
    ideal = macs / macs_per_cycle
    return (f"util test={name} value={ideal / max(cycles, 1):.3f} target=none cycles={cycles} "
            f"ideal={int(ideal)}"), ""


def sim_failures(log, name, status):
    """Failure lines of a failed simulation. Only a run that reaches the testbench's verdict has
    ended normally, and its closing FAIL and $fatal lines are not failures of their own."""
    end = [re.compile(rf"^FAIL test={re.escape(name)} cycles=\d+ failures=\d+$"),
           re.compile(r"^%Fatal: \S*mar_tb_top\.sv:\d+: .*: test failed$")]
    return xfail.log_failures(log, end, status)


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
        return name, False, sim_failures(log, name, result.returncode), measures
    events = read_trace(os.path.join(out_dir, "trace.txt"))
    # the start check takes the preempting decisions from the discipline model
    problems = sched_model.check_trace(os.path.join(out_dir, "trace.txt"), meta) if meta.get("sched_check") else []
    preempts = preempt_decisions(os.path.join(out_dir, "sched.txt")) if meta.get("sched_check") else {}
    starts = job_starts(events, os.path.join(out_dir, "stim.txt"), case.get("start_operands") == "first_read",
                        os.path.join(out_dir, "tb.cfg"), preempts)
    found, start_problems = check_starts(starts, name)
    measures = "\n".join(filter(None, [measures] + found))
    stale_reads = reads_after_abort(events, os.path.join(out_dir, "stim.txt"))
    if stale_reads:
        return name, False, ["read after abort: " + r for r in stale_reads], measures
    if meta.get("sched_check"):
        if problems:
            return name, False, ["schedule: " + p for p in problems], measures
        summary = os.path.join(out_dir, "sched.txt")
        if os.path.exists(summary):
            with open(summary) as f:
                found = [line.strip() for line in f if line.startswith(("preempt", "idle"))]
            measures = "\n".join(filter(None, [measures] + found))
    if case.get("start_bound") == "report":
        measures = "\n".join(filter(None, [measures, start_range(starts, name, len(start_problems))]))
    if meta.get("observe"):
        hits, problems = rand_check.check(case, out_dir, meta)
        measures = "\n".join(filter(None, [measures, hits]))
        if problems:
            return name, False, ["outcome: " + p for p in problems], measures
    # a case may ask for the start bound to be measured only
    if start_problems and not case.get("start_bound") == "report":
        return name, False, ["start bound: " + p for p in start_problems], measures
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
    parser.add_argument("--sim")
    parser.add_argument("--cases")
    parser.add_argument("--out", required=True)
    parser.add_argument("--xfail")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--summary", action="store_true", help="print the start measures of the logs in --out")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    if args.summary:
        print("\n".join(start_summary(args.out, args.names)))
        return 0
    if not (args.sim and args.cases and args.xfail):
        parser.error("--sim, --cases and --xfail are required")

    paths = sorted(os.path.join(args.cases, f) for f in os.listdir(args.cases) if f.endswith(".json"))
    if args.names:
        paths = [p for p in paths if os.path.basename(p)[:-5] in args.names]
    if not paths:
        print("FAIL no cases found")
        return 1
    known = xfail.load(args.xfail)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_case, args.sim, p, args.out, args.timeout) for p in paths]
        for future in futures:
            name, passed, reason, measures = future.result()
            if measures:
                print(measures)
            word, text = xfail.verdict(name, passed, reason, known)
            failed += word == "FAIL"
            print(xfail.report(word, name, text))
            sys.stdout.flush()
    print(f"{'PASS' if failed == 0 else 'FAIL'} test-top cases={len(paths)} failed={failed}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
