import argparse
import json
import math
import os
import sys
from collections import Counter

import numpy as np

import mar_case
import mar_model as mm

INT_PAIRS = [("int8", "int8"), ("int8", "int4"), ("int4", "int4")]
FP_PAIRS = [(a, b) for a in ("e4m3", "e5m2") for b in ("e4m3", "e5m2")]
# pairs that are not a mode, retired with DECODE_ERROR
BAD_PAIRS = [("int4", "int8"), ("int8", "e4m3"), ("e5m2", "int4"), ("int4", "e5m2")]
INT_OUTS = ["int8", "int32"]
FP_OUTS = ["fp32", "e4m3", "e5m2"]
SHAPES = ["full", "half", "quarter"]
DISCIPLINES = ["fp", "rm", "edf"]
ROLES = ["plain", "abort", "budget"]
FAR_DEADLINE = 0x40000000

# the engine's clock is 533 MHz and the seeds are kept short
MIN_TARGET_CYCLES = 8000
MAX_TARGET_CYCLES = 30000
SPAD_LINES = mm.SPAD_HALF_LINES


def k_contiguous_int4(spec):
    return (spec["fmt_a"] == "int4" and not spec["trans_a"]) or (spec["fmt_b"] == "int4" and spec["trans_b"])


def fields(spec):
    """Model fields of a GEMM spec for the window rule and the cycle estimate."""
    return {"m": spec["m"], "n": spec["n"], "k": spec["k"], "kc": spec.get("kc", 0),
            "mb": spec.get("mb", 1), "nb": spec.get("nb", 1), "shape": mar_case.SHAPES[spec["shape"]],
            "trans_a": spec["trans_a"], "trans_b": spec["trans_b"],
            "fmt_a": mar_case.FORMATS[spec["fmt_a"]], "fmt_b": mar_case.FORMATS[spec["fmt_b"]],
            "fmt_out": mar_case.OUT_FORMATS[spec["out"]]}


def gemm_cycles(spec, latency):
    """Rough run length of a GEMM: its k-steps, a fill per tile and a load round trip per block."""
    f = fields(spec)
    tm = mm.ARRAY_DIM if f["shape"] == mm.SHAPE_FULL else mm.ARRAY_DIM // 2
    tn = mm.ARRAY_DIM // 2 if f["shape"] == mm.SHAPE_QUARTER else mm.ARRAY_DIM
    tiles_m, tiles_n = mm.ceil_div(f["m"], tm), mm.ceil_div(f["n"], tn)
    chunks = mm.ceil_div(f["k"], mm.kc_effective(f))
    blocks = mm.ceil_div(tiles_m, f["mb"]) * mm.ceil_div(tiles_n, f["nb"]) * chunks
    return mm.min_run_cycles(f) + 40 * tiles_m * tiles_n * chunks + blocks * (latency + 120) + 2 * latency + 300


def log_size(rng, high):
    return int(min(high, max(1, round(math.exp(rng.uniform(0, math.log(high)))))))


def int_post(rng, spec):
    if rng.random() < 0.3:
        spec["relu"] = 1
    if rng.random() < 0.35:
        spec["bias"] = sorted(int(v) for v in rng.integers(-40000, 40000, size=2))
    if rng.random() < 0.35:
        spec["scale"] = [sorted(int(v) for v in rng.integers(-3000, 3000, size=2)),
                         sorted(int(v) for v in rng.integers(0, 24, size=2))]
    if rng.random() < 0.25:
        spec["clamp"] = [int(v) for v in rng.integers(-3000, 3000, size=2)]


def fp_post(rng, spec):
    if rng.random() < 0.3:
        spec["relu"] = 1
    if rng.random() < 0.35:
        spec["bias"] = sorted(float(v) for v in np.round(rng.uniform(-8, 8, size=2), 3))
    if rng.random() < 0.35:
        spec["scale"] = sorted(float(v) for v in np.round(rng.uniform(-2, 2, size=2), 3))
    if rng.random() < 0.25:
        spec["clamp"] = [float(v) for v in np.round(rng.uniform(-40, 40, size=2), 3)]


def shrunk(spec, lines, room, latency):
    """The spec with M, N and K halved and single-tile blocks until it fits, or None."""
    spec = dict(spec, mb=1, nb=1)
    # the small fallback GEMM is taken whatever the room, so a shrunk one as long may be too
    floor = gemm_cycles({"fmt_a": "int8", "fmt_b": "int8", "out": "int8", "shape": "quarter", "trans_a": 0,
                         "trans_b": 0, "m": 16, "n": 16, "k": 32}, latency)
    for _ in range(12):
        lower, upper = mm.window_lines_needed(fields(spec))
        if lower <= lines and upper <= lines and gemm_cycles(spec, latency) <= max(room, floor):
            return spec
        spec["m"], spec["n"], spec["k"] = max(1, spec["m"] // 2), max(1, spec["n"] // 2), max(1, spec["k"] // 2)
        kc = spec.get("kc", 0) // 2
        if kc % 2 and k_contiguous_int4(spec):
            kc += 1
        if 0 < kc < spec["k"]:
            spec["kc"] = kc
        else:
            spec.pop("kc", None)
    return None


def random_gemm(rng, lines, room, latency, plain, shrink=False):
    """A GEMM whose buffers fit a window of the given lines and whose run fits the room left."""
    bad = plain and rng.random() < 0.04
    spec = None
    for _ in range(60):
        roll = rng.random()
        if bad:
            fmt_a, fmt_b = BAD_PAIRS[rng.integers(len(BAD_PAIRS))]
            outs = INT_OUTS + FP_OUTS
        elif roll < 0.55:
            fmt_a, fmt_b = INT_PAIRS[rng.integers(len(INT_PAIRS))]
            outs = INT_OUTS
        else:
            fmt_a, fmt_b = FP_PAIRS[rng.integers(len(FP_PAIRS))]
            outs = FP_OUTS
        spec = {"type": "gemm", "fmt_a": fmt_a, "fmt_b": fmt_b, "out": outs[rng.integers(len(outs))],
                "shape": SHAPES[rng.integers(3)], "trans_a": int(rng.integers(2)), "trans_b": int(rng.integers(2)),
                "m": log_size(rng, 300), "n": log_size(rng, 300),
                "k": int(rng.integers(300, 1025)) if rng.random() < 0.06 else log_size(rng, 300)}
        if spec["k"] > 1 and rng.random() < 0.4:
            kc = int(rng.integers(1, spec["k"]))
            if kc % 2 and k_contiguous_int4(spec):
                kc += 1
            spec["kc"] = kc
        if rng.random() < 0.25:
            spec["mb"] = int(rng.integers(1, 5))
            spec["nb"] = int(rng.integers(1, 5))
        if fmt_a in ("e4m3", "e5m2") and fmt_b in ("e4m3", "e5m2"):
            fp_post(rng, spec)
            spec["data"] = str(rng.choice(["random", "random", "random", "normal", "sparse", "special",
                                           "subnormal", "large", "positive"]))
        else:
            int_post(rng, spec)
            spec["data"] = str(rng.choice(["random", "random", "random", "sparse", "extreme"]))
        spec["unaligned"] = bool(rng.random() < 0.5)
        if rng.random() < 0.5:
            spec["stride_pad"] = "random"
        if rng.random() < 0.2:
            spec["fill_gaps"] = True
        if (fmt_a, fmt_b) not in INT_PAIRS + FP_PAIRS:
            spec["m"], spec["n"], spec["k"] = min(spec["m"], 40), min(spec["n"], 40), min(spec["k"], 40)
            return spec, 400
        lower, upper = mm.window_lines_needed(fields(spec))
        cycles = gemm_cycles(spec, latency)
        if lower <= lines and upper <= lines and cycles <= room:
            return spec, cycles
    smaller = shrunk(spec, lines, room, latency) if shrink and spec is not None else None
    if smaller is not None:
        return smaller, gemm_cycles(smaller, latency)
    spec = {"type": "gemm", "fmt_a": "int8", "fmt_b": "int8", "out": "int8", "shape": "quarter",
            "trans_a": 0, "trans_b": 0, "m": int(rng.integers(1, 17)), "n": int(rng.integers(1, 17)),
            "k": int(rng.integers(1, 33))}
    return spec, gemm_cycles(spec, latency)


def windows(rng, count):
    """Disjoint scratchpad windows in random order, with their sizes drawn at random."""
    weights = rng.uniform(0.3, 1.0, size=count)
    sizes = [max(128, int(SPAD_LINES * w / weights.sum()) // 32 * 32) for w in weights]
    while sum(sizes) > SPAD_LINES:
        largest = int(np.argmax(sizes))
        sizes[largest] -= 32
    spare = SPAD_LINES - sum(sizes)
    order = rng.permutation(count)
    first = 0
    out = [None] * count
    for i in order:
        gap = int(rng.integers(0, spare // 32 + 1)) * 32 if spare >= 32 and rng.random() < 0.3 else 0
        spare -= gap
        first += gap
        out[i] = [first, sizes[i]]
        first += sizes[i]
    return out


def generate(seed, wide=False):
    rng = np.random.default_rng(seed)
    # the wide additions draw from a stream of their own, so the draws of a plain seed never move
    extra = np.random.default_rng([seed, 1]) if wide else None
    reset = rng.random() < 0.1
    if wide and not reset:
        reset = extra.random() < 0.1
    keep = wide and reset and extra.random() < 0.6
    count = int(rng.choice([rng.integers(1, 5), rng.integers(5, 13), rng.integers(13, 33)], p=[0.3, 0.4, 0.3]))
    ctxs = [int(c) for c in rng.choice(mm.NUM_CTX, size=count, replace=False)]
    target = int(rng.integers(MIN_TARGET_CYCLES, MAX_TARGET_CYCLES))
    read_lo = int(rng.integers(20, 120))
    write_lo = int(rng.integers(20, 120))
    memory = {"read_latency": read_lo, "read_latency_max": int(rng.integers(read_lo, 401)),
              "write_latency": write_lo, "write_latency_max": int(rng.integers(write_lo, 401)),
              "backpressure": int(rng.integers(0, 41)), "reorder": int(rng.integers(2)),
              "interleave": int(rng.integers(2)), "axil_stall": int(rng.choice([0, 0, 2, 6]))}
    latency = (memory["read_latency"] + memory["read_latency_max"]) // 2 + memory["backpressure"] * 2
    prescaler = int(rng.integers(0, 4))
    window = windows(rng, count)

    roles = [str(rng.choice(ROLES, p=[0.6, 0.2, 0.2])) for _ in ctxs]
    if reset:
        roles = ["plain" if role == "abort" else role for role in roles]
    if keep:
        # a budget abort in one run and not in the other would leave its skipped outputs written
        roles = ["plain" if role == "budget" else role for role in roles]
    room = target
    contexts = []
    for i, ctx in enumerate(ctxs):
        role = roles[i]
        share = max(800, room // max(1, count - i))
        descs = []
        used = 0
        for _ in range(int(rng.integers(1, 7))):
            kind = rng.random()
            if role != "budget" and kind < 0.15:
                descs.append({"type": "nop"})
                used += 200
                continue
            gemm, cycles = random_gemm(rng, window[i][1], max(600, share - used), latency, role == "plain", wide)
            if role == "plain" and rng.random() < 0.06:
                gemm["error"] = {"operand": str(rng.choice(["a", "b", "c"])),
                                 "resp": str(rng.choice(["slverr", "decerr"]))}
                vectors = [name for name in ("bias", "scale") if name in gemm]
                if wide and vectors and extra.random() < 0.4:
                    gemm["error"]["operand"] = str(extra.choice(vectors))
            descs.append(gemm)
            used += cycles
            if used >= share:
                break
        if wide and role == "plain":
            for at in range(len(descs)):
                if extra.random() < 0.05:
                    descs[at] = decode_error(extra)
                    used += 400
        for d in descs:
            flags = []
            if role == "budget" or rng.random() < 0.4:
                flags.append("eoj")
            if rng.random() < 0.5:
                flags.append("irq")
            if rng.random() < 0.15:
                flags.append("fence")
            d["flags"] = flags
        if "eoj" not in descs[-1]["flags"]:
            descs[-1]["flags"].append("eoj")
        room = max(0, room - used)
        spec = {"ctx": ctx, "descriptors": descs, "window": window[i], "role": role,
                "priority": int(rng.integers(0, 16)), "period": int(rng.integers(50, 5000)),
                "deadline": FAR_DEADLINE, "deadline_miss": "either", "estimate": used}
        control = mm.CTX_CONTROL_ENABLE
        jobs = sum("eoj" in d["flags"] for d in descs)
        if rng.random() < 0.3 and jobs > 0:
            control |= mm.CTX_CONTROL_PERIODIC
            spacing = max(1, jobs - 1) * (prescaler + 1)
            spec["period"] = int(rng.integers(100, max(200, int(0.6 * target) // spacing)))
        if rng.random() < 0.4:
            spec["deadline"] = int(rng.integers(100, 20000))
        if role == "budget":
            steps = [mm.min_run_cycles(fields(d)) for d in descs if d["type"] == "gemm" and
                     (d["fmt_a"], d["fmt_b"]) in INT_PAIRS + FP_PAIRS]
            typical = int(np.median(steps)) if steps else 100
            spec["budget"] = max(1, int(typical * rng.uniform(0.3, 3.0)))
            if rng.random() < 0.7:
                control |= mm.CTX_CONTROL_OVERRUN_ABORT
            for d in descs:
                d.pop("error", None)
        spec["control"] = control
        log2 = max(1, math.ceil(math.log2(len(descs))))
        spec["ring_log2"] = int(min(15, log2 + rng.integers(0, 3)))
        contexts.append(spec)

    place_semaphores(rng, contexts)
    for spec in contexts:
        need = math.ceil(math.log2(len(spec["descriptors"])))
        spec["ring_log2"] = max(spec["ring_log2"], need)
        # a ring refilled after it wraps waits for its own records only, so a waiter never wraps
        waits = any(d["type"] == "wait" for d in spec["descriptors"])
        if wide and not reset and not waits and need > 0 and extra.random() < 0.25:
            spec["ring_log2"] = max(0, need - 1 - int(extra.integers(0, 2)))

    estimate = sum(spec["estimate"] for spec in contexts) + 150 * sum(len(s["descriptors"]) for s in contexts)
    prologue = [f"reg LEAD_TIME 0x{int(rng.integers(0, 3000)):x}"]
    case = {"name": f"{'wide' if wide else 'rand'}_{seed}", "seed": seed, "discipline": DISCIPLINES[rng.integers(3)],
            "prescaler": prescaler, "memory": memory, "sched_check": True, "observe": True,
            "irq_enable": int(rng.integers(0, 1 << 32)), "err_enable": 0xC,
            "max_cycles": 4 * estimate + 150000}
    if wide:
        case["high_addresses"] = bool(extra.random() < 0.3)
    if reset:
        case["reset_after"] = int(rng.integers(100, max(200, estimate // 2)))
        case["reset_in_traffic"] = True
        case["reset_keep_memory"] = keep
    else:
        timed(rng, case, contexts, prologue, estimate)
    case["prologue"] = prologue
    case["contexts"] = [{key: value for key, value in spec.items() if key not in ("role", "estimate")}
                        for spec in contexts]
    case["estimate"] = estimate
    return case, contexts


def decode_error(rng):
    """A descriptor that fails one decode check other than a pair of formats that is not a mode."""
    kind = str(rng.choice(["out", "shape", "block", "kc_odd", "window", "sem", "type"]))
    size = {"m": int(rng.integers(1, 41)), "n": int(rng.integers(1, 41)), "k": int(rng.integers(3, 41))}
    gemm = dict({"type": "gemm", "fmt_a": "int8", "fmt_b": "int8", "out": "int8", "shape": "quarter",
                 "trans_a": int(rng.integers(2)), "trans_b": int(rng.integers(2)), "decode": kind}, **size)
    if kind == "out":
        fp = rng.random() < 0.5
        if fp:
            gemm["fmt_a"], gemm["fmt_b"], gemm["out"] = "e4m3", "e5m2", "fp32"
        gemm["out_code"] = int(rng.choice([0, 1, 5, 6, 7] if fp else [2, 3, 4, 5, 6, 7]))
    elif kind == "shape":
        gemm["shape_code"] = 3
    elif kind == "block":
        gemm["mb" if rng.random() < 0.5 else "nb"] = 0
    elif kind == "kc_odd":
        gemm["fmt_a"], gemm["trans_a"], gemm["out"] = "int4", 0, "int32"
        gemm["fmt_b"] = "int4"
        gemm["kc"] = int(rng.integers(0, (gemm["k"] - 1) // 2)) * 2 + 1
    elif kind == "window":
        gemm["mb"], gemm["nb"], gemm["shape"] = 200, 200, "full"
    elif kind == "sem":
        return {"type": str(rng.choice(["signal", "wait"])), "sem": int(rng.integers(mm.NUM_SEM, 256)), "target": 1,
                "decode": kind}
    else:
        return {"type": "raw", "code": int(rng.integers(4, 256)), "decode": kind}
    return gemm


def place_semaphores(rng, contexts):
    """SEM_SIGNAL and SEM_WAIT pairs that cannot deadlock: each semaphore has one signalling and one
    waiting context, signals go only from lower to higher rank, a waiter's targets rise in ring
    order up to the number of signals, and no signalling context can be aborted by software."""
    rank = {spec["ctx"]: r for r, spec in enumerate(contexts[i] for i in rng.permutation(len(contexts)))}
    producers = [s for s in contexts if s["role"] == "plain"]
    waiters = [s for s in contexts if s["role"] in ("plain", "abort")]
    sem = 0
    for _ in range(int(rng.integers(0, 6))):
        if sem >= mm.NUM_SEM or not producers or not waiters:
            break
        producer = producers[rng.integers(len(producers))]
        later = [w for w in waiters if rank[w["ctx"]] > rank[producer["ctx"]]]
        if not later:
            continue
        waiter = later[rng.integers(len(later))]
        signals = int(rng.integers(1, 4))
        for _ in range(signals):
            at = int(rng.integers(0, len(producer["descriptors"]) + 1))
            producer["descriptors"].insert(at, {"type": "signal", "sem": sem, "flags": []})
        targets = sorted(int(t) for t in rng.integers(1, signals + 1, size=int(rng.integers(1, signals + 1))))
        positions = sorted(int(p) for p in rng.integers(0, len(waiter["descriptors"]), size=len(targets)))
        for offset, (at, goal) in enumerate(zip(positions, targets)):
            waiter["descriptors"].insert(at + offset, {"type": "wait", "sem": sem, "target": goal, "flags": []})
        sem += 1
    for spec in contexts:
        if "eoj" not in spec["descriptors"][-1]["flags"]:
            spec["descriptors"][-1]["flags"].append("eoj")


def timed(rng, case, contexts, prologue, estimate):
    """Doorbells, ABORT writes, discipline switches and Q-channel requests at random cycles."""
    horizon = max(1000, estimate)
    for spec in contexts:
        if rng.random() < 0.5:
            first = int(rng.integers(0, horizon * 0.6))
            spec["doorbell_at"] = first
        else:
            first = 0
        if len(spec["descriptors"]) > 1 and rng.random() < 0.3:
            split = int(rng.integers(1, len(spec["descriptors"])))
            later = first + int(rng.integers(60, horizon * 0.5))
            spec["late_doorbell"] = {"from": split, "trigger": f"cycle any 0 {later}"}
    for spec in contexts:
        if spec["role"] == "abort":
            for _ in range(int(rng.integers(1, 4))):
                prologue.append(f"after cycle any 0 {int(rng.integers(0, horizon))} abort {spec['ctx']}")
    for _ in range(int(rng.integers(0, 4))):
        prologue.append(f"after cycle any 0 {int(rng.integers(0, horizon))} reg DISCIPLINE {int(rng.integers(4))}")
    for _ in range(int(rng.integers(0, 3))):
        prologue.append(f"after cycle any 0 {int(rng.integers(0, horizon))} qreq either {int(rng.integers(20, 200))}")


def stimulus_histogram(case, contexts):
    hits = Counter()
    for spec in contexts:
        hits[f"role_{spec['role']}"] += 1
        hits["periodic"] += bool(spec["control"] & mm.CTX_CONTROL_PERIODIC)
        hits["overrun_abort"] += bool(spec["control"] & mm.CTX_CONTROL_OVERRUN_ABORT)
        hits["doorbell_at"] += "doorbell_at" in spec
        hits["late_doorbell"] += "late_doorbell" in spec
        hits["wrap"] += len(spec["descriptors"]) > 1 << spec["ring_log2"]
        for d in spec["descriptors"]:
            hits[d["type"]] += 1
            if "decode" in d:
                hits[f"decode_{d['decode']}"] += 1
            for flag in d["flags"]:
                hits[flag] += 1
            if d["type"] != "gemm":
                continue
            hits[f"{d['fmt_a']}x{d['fmt_b']}"] += 1
            hits[f"out_{d['out']}"] += 1
            hits[d["shape"]] += 1
            hits[f"layout_{d['trans_a']}{d['trans_b']}"] += 1
            hits["kchunk"] += 0 < d.get("kc", 0) < d["k"]
            hits["k_over_300"] += d["k"] > 300
            hits["unaligned"] += d.get("unaligned", False)
            hits["dma_error"] += "error" in d
            for post in ("relu", "bias", "scale", "clamp"):
                hits[post] += post in d
    for line in case["prologue"]:
        for word in ("abort", "DISCIPLINE", "qreq"):
            hits[f"timed_{word.lower()}"] += f" {word} " in f" {line} "
    hits["high_addresses"] = int(case.get("high_addresses", False))
    hits["reset_keep_memory"] = int(case.get("reset_keep_memory", False))
    return (f"stimulus test={case['name']} contexts={len(contexts)} estimate={case['estimate']} "
            f"reset={int('reset_after' in case)} " + " ".join(f"{k}={v}" for k, v in sorted(hits.items())))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, nargs="*", default=[])
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--count", type=int, default=0)
    parser.add_argument("--out", required=True)
    parser.add_argument("--wide", action="store_true", help="write wide_<seed>, the seed with the additions")
    args = parser.parse_args()
    seeds = list(args.seed) + list(range(args.first, args.first + args.count))
    os.makedirs(args.out, exist_ok=True)
    for seed in seeds:
        case, contexts = generate(seed, args.wide)
        with open(os.path.join(args.out, f"{case['name']}.json"), "w") as f:
            json.dump(case, f, indent=1)
        print(stimulus_histogram(case, contexts))
    return 0


if __name__ == "__main__":
    sys.exit(main())
