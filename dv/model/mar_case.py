import argparse
import json
import os
import sys

import numpy as np

import mar_model as mm

FORMATS = {"int8": mm.FMT_INT8, "int4": mm.FMT_INT4, "e4m3": mm.FMT_E4M3, "e5m2": mm.FMT_E5M2}
OUT_FORMATS = {"int8": mm.OUT_INT8, "int32": mm.OUT_INT32, "fp32": mm.OUT_FP32, "e4m3": mm.OUT_E4M3,
               "e5m2": mm.OUT_E5M2}
SHAPES = {"full": mm.SHAPE_FULL, "half": mm.SHAPE_HALF, "quarter": mm.SHAPE_QUARTER}
TYPES = {"nop": mm.DESC_NOP, "gemm": mm.DESC_GEMM, "signal": mm.DESC_SEM_SIGNAL, "wait": mm.DESC_SEM_WAIT}
FLAGS = {"eoj": mm.FLAG_END_OF_JOB, "irq": mm.FLAG_IRQ, "fence": mm.FLAG_FENCE}
DISCIPLINES = {"fp": 0, "rm": 1, "edf": 2}
ABORTS = {"sw": mm.ST_SW_ABORT, "budget": mm.ST_BUDGET_ABORT, "quadrant_failed": mm.QUADRANT_FAILED}
POISON = 0xDEADBEEF
REG_SPAD_CONFIG = 0x03C
CTX_BASE = 0x800
CTX_STRIDE = 0x40
CTX_BUDGET = 0x20
CTX_CONTROL = 0x28
DEFAULT_MEMORY = {"read_latency": 20, "write_latency": 20, "backpressure": 20, "reorder": 1, "interleave": 1}
GUARD = 64


class Allocator:
    def __init__(self, base, rng):
        self.next = base
        self.rng = rng

    def take(self, size, unaligned):
        start = (self.next + 4095) & ~4095
        if unaligned:
            start += int(self.rng.integers(1, 32))
        self.next = start + size + 2 * GUARD
        return start


FP8_SPECIALS = {mm.FMT_E4M3: [0x7F, 0xFF, 0x00, 0x80, 0x7E, 0xFE, 0x01, 0x81],
                mm.FMT_E5M2: [0x7C, 0xFC, 0x7D, 0xFF, 0x00, 0x80, 0x7B, 0xFB, 0x01]}


def operand_data(rng, shape, dist, fmt=mm.FMT_INT8):
    """Operand elements: int8 values for the integer formats, codes for FP8."""
    if fmt in mm.FP8_FORMATS:
        return fp8_data(rng, shape, dist, fmt)
    low, high = (-8, 8) if fmt == mm.FMT_INT4 else (-128, 128)
    if dist == "extreme":
        values = [-8, 7, -7] if fmt == mm.FMT_INT4 else [-128, 127, -127]
        return rng.choice(np.array(values, dtype=np.int8), size=shape)
    data = rng.integers(low, high, size=shape, dtype=np.int64).astype(np.int8)
    if dist == "sparse":
        data[rng.random(shape) < 0.5] = 0
    return data


def fp8_data(rng, shape, dist, fmt):
    exp_bits, frac_bits = mm.FP8_LAYOUT[fmt][:2]
    if dist == "random":
        # every finite code, so sums span the whole exponent range
        codes = rng.integers(0, 256, size=shape).astype(np.uint8)
        finite = np.isfinite(mm.fp8_to_f32(codes, fmt))
        return np.where(finite, codes, codes & 0x83).astype(np.uint8)
    if dist in ("subnormal", "large"):
        top_exponent = (1 << exp_bits) - (1 if fmt == mm.FMT_E4M3 else 2)
        exponent = rng.integers(0, 2, size=shape)
        if dist == "large":
            exponent = top_exponent - exponent
        fraction = rng.integers(0, 1 << frac_bits, size=shape)
        sign = rng.integers(0, 2, size=shape) << 7
        codes = (sign | (exponent << frac_bits) | fraction).astype(np.uint8)
        nan = np.isnan(mm.fp8_to_f32(codes, fmt))
        return np.where(nan, codes - 1, codes).astype(np.uint8)
    codes = mm.f32_to_fp8(rng.normal(0.0, 1.0, size=shape).astype(np.float32), fmt)
    if dist == "positive":
        codes = codes & 0x7F
        codes[codes == 0] = mm.f32_to_fp8(np.ones(1, dtype=np.float32), fmt)[0]
    elif dist == "sparse":
        zero = rng.random(shape) < 0.5
        codes = np.where(zero, rng.choice(np.array([0x00, 0x80], dtype=np.uint8), size=shape), codes)
    elif dist == "special":
        special = rng.random(shape) < 0.01
        codes = np.where(special, rng.choice(np.array(FP8_SPECIALS[fmt], dtype=np.uint8), size=shape), codes)
    return codes.astype(np.uint8)


def stored_rows(values, fmt, rng):
    """Bytes of the stored rows, INT4 packed low nibble first with a random pad nibble."""
    if fmt == mm.FMT_INT4:
        count = values.shape[1]
        nibbles = (values.astype(np.int16) & 0xF).astype(np.uint8)
        if count % 2:
            pad = rng.integers(0, 16, size=(values.shape[0], 1)).astype(np.uint8)
            nibbles = np.concatenate([nibbles, pad], axis=1)
        return nibbles[:, 0::2] | (nibbles[:, 1::2] << 4)
    return np.ascontiguousarray(values).view(np.uint8)


def place_rows(memory, addr, stride, rows):
    memory.write_rows(addr, stride, np.ascontiguousarray(rows).view(np.uint8))


def f32_word(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def fp_vector(rng, n, spec):
    """Binary32 vector from a [low, high] range or a list of values repeated across N."""
    if isinstance(spec, dict):
        values = np.resize(np.array(spec["values"], dtype=np.float64), n)
    else:
        values = rng.uniform(spec[0], spec[1], size=n)
    return values.astype(np.float32).astype("<f4").view(np.uint8)


def build_gemm(spec, rng, alloc, memory, errors):
    """Place the operands of one GEMM in memory and return its descriptor fields."""
    m, n, k = spec["m"], spec["n"], spec["k"]
    unaligned = spec.get("unaligned", False)
    d = {
        "type": mm.DESC_GEMM,
        "fmt_a": FORMATS[spec.get("fmt_a", "int8")],
        "fmt_b": FORMATS[spec.get("fmt_b", "int8")],
        "fmt_out": spec["out_code"] if "out_code" in spec else OUT_FORMATS[spec.get("out", "int8")],
        "shape": spec["shape_code"] if "shape_code" in spec else SHAPES[spec.get("shape", "full")],
        "trans_a": spec.get("trans_a", 0),
        "trans_b": spec.get("trans_b", 0),
        "m": m, "n": n, "k": k, "kc": spec.get("kc", 0),
        "mb": spec.get("mb", 1), "nb": spec.get("nb", 1),
        "relu": spec.get("relu", 0), "bias_en": 0, "scale_en": 0, "clamp_en": 0,
    }

    def pad():
        value = spec.get("stride_pad", 0)
        return int(rng.integers(1, 48)) if value == "random" else value

    dist = spec.get("data", "random")
    a = operand_data(rng, (m, k), spec.get("data_a", dist), d["fmt_a"])
    b = operand_data(rng, (k, n), spec.get("data_b", dist), d["fmt_b"])
    for operand, row, col, value in spec.get("inject", []):
        (a if operand == "a" else b)[row, col] = value
    a_rows = stored_rows(a.T if d["trans_a"] else a, d["fmt_a"], rng)
    b_rows = stored_rows(b.T if d["trans_b"] else b, d["fmt_b"], rng)
    d["a_stride"] = a_rows.shape[1] + pad()
    d["b_stride"] = b_rows.shape[1] + pad()
    d["a"] = alloc.take(a_rows.shape[0] * d["a_stride"], unaligned)
    d["b"] = alloc.take(b_rows.shape[0] * d["b_stride"], unaligned)
    if spec.get("fill_gaps", False):
        # bytes between stored rows must not reach the result
        for name, rows in (("a", a_rows), ("b", b_rows)):
            span = (rows.shape[0] - 1) * d[name + "_stride"] + rows.shape[1]
            memory.write(d[name], rng.integers(0, 256, size=span, dtype=np.int64).astype(np.uint8))
    place_rows(memory, d["a"], d["a_stride"], a_rows)
    place_rows(memory, d["b"], d["b_stride"], b_rows)

    if mm.is_fp8_mode(d):
        build_fp_post(spec, rng, alloc, memory, d, unaligned)
    else:
        build_int_post(spec, rng, alloc, memory, d, unaligned)

    ob = mm.out_bytes(d["fmt_out"])
    d["c_stride"] = n * ob + pad()
    span = (m - 1) * d["c_stride"] + n * ob
    d["c"] = alloc.take(span, unaligned)
    memory.write(d["c"] - GUARD, rng.integers(0, 256, size=span + 2 * GUARD, dtype=np.int64).astype(np.uint8))

    if "error" in spec:
        target = spec["error"]["operand"]
        start = d[target]
        if target in ("bias", "scale"):
            end = start + 4 * n
        else:
            rows, length = {"a": a_rows.shape, "b": b_rows.shape}.get(target, (m, n * ob))
            end = start + (rows - 1) * d[target + "_stride"] + length
        kind = spec["error"].get("resp", "slverr")
        errors.append((start & ~31, (end + 31) & ~31, target != "c", target == "c", 2 if kind == "slverr" else 3))
    return d


def build_int_post(spec, rng, alloc, memory, d, unaligned):
    """Integer bias, scale words and clamp bounds."""
    n = d["n"]
    if "bias" in spec:
        lo, hi = spec["bias"]
        d["bias_en"] = 1
        d["bias"] = alloc.take(4 * n, unaligned)
        memory.write(d["bias"], rng.integers(lo, hi + 1, size=n, dtype=np.int64).astype("<i4").view(np.uint8))
    if "scale" in spec:
        mult_range, shift_range = spec["scale"]
        d["scale_en"] = 1
        d["scale"] = alloc.take(4 * n, unaligned)
        mult = rng.integers(mult_range[0], mult_range[1] + 1, size=n, dtype=np.int64) & 0xFFFF
        shift = rng.integers(shift_range[0], shift_range[1] + 1, size=n, dtype=np.int64)
        memory.write(d["scale"], (mult | (shift << 16)).astype("<u4").view(np.uint8))
    if "clamp" in spec:
        d["clamp_en"] = 1
        d["clamp_min"], d["clamp_max"] = spec["clamp"]


def build_fp_post(spec, rng, alloc, memory, d, unaligned):
    """Binary32 bias, scale and clamp bounds of an FP8 GEMM."""
    n = d["n"]
    if "bias" in spec:
        d["bias_en"] = 1
        d["bias"] = alloc.take(4 * n, unaligned)
        memory.write(d["bias"], fp_vector(rng, n, spec["bias"]))
    if "scale" in spec:
        d["scale_en"] = 1
        d["scale"] = alloc.take(4 * n, unaligned)
        memory.write(d["scale"], fp_vector(rng, n, spec["scale"]))
    if "clamp" in spec:
        d["clamp_en"] = 1
        d["clamp_min"], d["clamp_max"] = (f32_word(value) for value in spec["clamp"])


def build_descriptor(spec, rng, alloc, memory, errors):
    kind = spec["type"]
    flags = sum(FLAGS[f] for f in spec.get("flags", []))
    if kind == "gemm":
        d = build_gemm(spec, rng, alloc, memory, errors)
    else:
        d = {"type": TYPES.get(kind, spec.get("code", 0)), "sem": spec.get("sem", 0),
             "target": spec.get("target", 0)}
        if kind == "raw":
            d["type"] = spec["code"]
    d["flags"] = flags
    return d


def c_line(d):
    fields = " ".join(f"{key}=0x{d.get(key, 0) & ((1 << 40) - 1):x}" for key in mm.GEMM_FIELDS)
    return f"type=0x{d['type']:x} flags=0x{d['flags']:x} sem=0x{d.get('sem', 0):x} " \
           f"target=0x{d.get('target', 0):x} {fields}"


def expand(case, out_dir):
    config = mm.CONFIGS[case.get("config", "full")]
    rng = np.random.default_rng(case.get("seed", 1))
    memory = mm.Memory()
    errors = []
    high = case.get("high_addresses", False)
    alloc = Allocator(0x5A_0000_0000 if high else 0x0_8000_0000, rng)
    ring_base = 0x13_4000_0000 if high else 0x0_4000_0000

    contexts = []
    built = [[build_descriptor(s, rng, alloc, memory, errors) for s in spec["descriptors"]]
             for spec in case["contexts"]]
    windows = assign_windows(case["contexts"], built, config)
    for index, spec in enumerate(case["contexts"]):
        ctx = spec["ctx"]
        descs = built[index]
        window = windows[index]
        context = mm.Context(ctx, ring_base + 0x10000 * index + 0x80 * spec.get("ring_offset", 0),
                             spec.get("ring_log2", 4), window, spec.get("control", mm.CTX_CONTROL_ENABLE),
                             spec.get("priority", 0), spec.get("period", 0), spec.get("deadline", 0x40000000),
                             spec.get("budget", 0), spec.get("deadline_miss", False))
        if "budget_write" in spec:
            context.budget_writes[spec["budget_write"]["from"]] = spec["budget_write"]["value"]
        context.deadline_misses = {i: d["deadline_miss"] for i, d in enumerate(spec["descriptors"])
                                   if "deadline_miss" in d}
        contexts.append((context, descs))

    initial = memory.copy()
    aborts = {(a["ctx"], a["index"]): ABORTS[a.get("status", "sw")] for a in case.get("aborts", [])}
    within = within_budget(case)
    engine = mm.Engine(memory, [(lo, hi) for lo, hi, *_ in errors], aborts, config, within)
    for context, _ in contexts:
        engine.add_context(context)
    for s, value in case.get("sems", {}).items():
        engine.sems[int(s)] = value

    irq_enable = case.get("irq_enable", 0xFFFFFFFF)
    err_enable = case.get("err_enable", 0xF)
    program = [
        "reg CTRL 0x1",
        f"reg DISCIPLINE 0x{DISCIPLINES[case.get('discipline', 'fp')]:x}",
        f"reg PRESCALER 0x{case.get('prescaler', 0):x}",
        f"reg IRQ_ENABLE 0x{irq_enable:x}",
        f"reg ERR_ENABLE 0x{err_enable:x}",
    ]
    if config != mm.FULL:
        # the configuration that the model assumes must be the one the engine reports
        program += [f"expect CONFIG 0xffffff 0x{config.num_sem << 16 | config.num_ctx << 8 | config.array_dim:x}",
                    f"raw_read 0x{REG_SPAD_CONFIG:x} 0xffff 0x{config.spad_kib:x} 0"]
    if "time" in case:
        program += [f"reg TIME_HI 0x{case['time'] >> 32:x}", f"reg TIME_LO 0x{case['time'] & mm.MASK32:x}"]
    for s, value in case.get("sems", {}).items():
        program.append(f"sem {s} 0x{value:x}")
    # a context can be programmed disabled and enabled after its first doorbell
    enable_after = {spec["ctx"]: spec["enable_after"] for spec in case["contexts"] if "enable_after" in spec}
    for context, _ in contexts:
        control = context.control & ~mm.CTX_CONTROL_ENABLE if context.ctx in enable_after else context.control
        program.append(
            f"ctx {context.ctx} base=0x{context.ring_base:x} log2={context.ring_log2} prio={context.priority} "
            f"period={context.period} deadline={context.deadline} budget={context.budget} "
            f"window_first={context.window[0]} window_lines={context.window[1]} control={control}")

    observe = case.get("observe", False)
    if observe:
        for context, _ in contexts:
            context.budget = 0

    # batches of at most one ring of descriptors per context
    batches = {}
    for context, descs in contexts:
        slots = 1 << context.ring_log2
        batches[context.ctx] = [descs[i:i + slots] for i in range(0, len(descs), slots)]
    # one held doorbell, or a list of them in ring order
    late_doorbells = {}
    for spec in case["contexts"]:
        held = spec.get("late_doorbell", [])
        held = [held] if isinstance(held, dict) else held
        late_doorbells[spec["ctx"]] = [(h["from"], h["trigger"]) for h in held]
        if "budget_write" in spec and [h["from"] for h in held[:1]] != [spec["budget_write"]["from"]]:
            raise ValueError(f"ctx {spec['ctx']}: a BUDGET write goes with the first held doorbell, at its index")
    doorbell_at = {spec["ctx"]: spec["doorbell_at"] for spec in case["contexts"] if "doorbell_at" in spec}
    depth = max((len(b) for b in batches.values()), default=0)
    for batch in range(depth):
        ringing = []
        for context, _ in contexts:
            parts = batches[context.ctx]
            if batch >= len(parts):
                continue
            start = batch * (1 << context.ring_log2)
            if batch:
                program.append(f"poll_consumer {context.ctx} {start}")
            for offset, d in enumerate(parts[batch]):
                index = start + offset
                slot = context.slot_addr(index)
                words = mm.encode_descriptor(d) + [POISON, POISON]
                for w, value in enumerate(words):
                    memory.write32(slot + 4 * w, value)
                program.append(f"desc {context.ctx} {index} {c_line(d)}")
            ringing.append((context, start, start + len(parts[batch])))
        for context, start, producer in ringing:
            # the first doorbell of a context can be held for a number of cycles
            if batch == 0 and context.ctx in doorbell_at:
                program.append(f"defer_doorbell {context.ctx} cycle any 0 {doorbell_at[context.ctx]}")
            # descriptors from a given index on can be rung by a doorbell of their own, held until a trigger
            for late in late_doorbells.get(context.ctx, []):
                if start < late[0] < producer:
                    program.append(f"doorbell {context.ctx} {late[0]}")
                    # the doorbell before, if it is held as well, starts waiting before this one is held
                    program.append("wait 1")
                    program.append(f"defer_doorbell {context.ctx} {late[1]}")
                    # a BUDGET write goes right before the held doorbell, only on the first one, because
                    # an earlier held doorbell would take it
                    if late[0] in context.budget_writes:
                        addr = CTX_BASE + CTX_STRIDE * context.ctx + CTX_BUDGET
                        value = context.budget_writes[late[0]]
                        program.append(f"write_before_doorbell {context.ctx} 0x{addr:x} 0x{value:x} 0")
            program.append(f"doorbell {context.ctx} {producer}")
            engine.doorbell(context.ctx, producer)
            if batch == 0 and context.ctx in enable_after:
                program += enable_after[context.ctx]
                program.append(f"raw_write 0x{CTX_BASE + CTX_STRIDE * context.ctx + CTX_CONTROL:x} "
                               f"0x{context.control:x} 0")
        engine.run()

    # software writes of semaphores, timed by the prologue, release the waiters that are left
    for s, value in case.get("sem_writes", {}).items():
        engine.sems[int(s)] = value & mm.MASK32
    engine.run()

    polls = [f"poll_consumer {context.ctx} {context.consumer}" for context, _ in contexts]
    # polling can be held back so that the bus is free for writes that a case places to the cycle
    if "poll_after" in case:
        polls.insert(0, f"wait {case['poll_after']}")
    if observe:
        checks = observed_checks(case, contexts, engine, irq_enable, config)
    else:
        checks = fixed_checks(case, contexts, engine, irq_enable, err_enable, config)

    if "reset_after" in case:
        # the first run is either complete or still in traffic when the reset comes
        first = program if case.get("reset_in_traffic", False) else program + polls
        keep = " keep" if case.get("reset_keep_memory", False) else ""
        stim = first + [f"reset_mid {case['reset_after']}{keep}"] + program + polls + checks
    else:
        stim = program + polls + checks
    stim = list(case.get("prologue", [])) + stim + list(case.get("epilogue", [])) + ["end"]
    # the discipline model checks from the trace that each job named within its budget is charged below it
    stim = [f"sched within_budget {w['ctx']} {w['index']} {w['point']}" for w in case.get("within_budget", [])] + stim
    if config != mm.FULL:
        # tile counts of the checks after the run follow the array of the configuration
        stim = [f"sched array_dim {config.array_dim}"] + stim

    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "stim.txt"), "w") as f:
        f.write("\n".join(stim) + "\n")
    write_init(initial, os.path.join(out_dir, "init.hex"))
    write_expect(initial, memory, engine, os.path.join(out_dir, "expect.hex"))
    write_either(engine, os.path.join(out_dir, "either.hex"))
    meta = {
        "name": case["name"],
        "max_cycles": case.get("max_cycles", 200000),
        "memory": case.get("memory", {}),
        "errors": errors,
        "util_macs": case.get("util_macs", 0),
        "sched_check": case.get("sched_check", False),
        "discipline": DISCIPLINES[case.get("discipline", "fp")],
        "contexts": {c.ctx: {"priority": c.priority, "period": c.period, "deadline": c.deadline,
                             "control": c.control} for c, _ in contexts},
        "prescaler": case.get("prescaler", 0),
        "time": case.get("time", 0),
        "max_tile_gap": case.get("max_tile_gap", 0),
        "report_tile_gap": case.get("report_tile_gap", False),
        "util_report": case.get("util_report", 0),
        "gemm_tiles": gemm_tiles(contexts, engine, config),
        "config": case.get("config", "full"),
        "observe": observe,
        "records": [[ctx, index, record & 0xFF] for ctx, index, record in engine.records],
        "err_status": engine.err_status,
        "capture": error_capture(engine),
        "last_status": {c.ctx: c.last_status for c, _ in contexts if c.consumer},
    }
    with open(os.path.join(out_dir, "meta.json"), "w") as f:
        json.dump(meta, f, indent=1)
    settings = dict(DEFAULT_MEMORY, **case.get("memory", {}))
    settings["max_cycles"] = meta["max_cycles"]
    settings["util_macs"] = meta["util_macs"]
    settings["err_expected"] = int(engine.err_status != 0 or case.get("err_care", 0xF) != 0xF)
    with open(os.path.join(out_dir, "tb.cfg"), "w") as f:
        for key, value in settings.items():
            f.write(f"{key} {int(value)}\n")
        for lo, hi, on_read, on_write, resp in errors:
            f.write(f"error {lo} {hi} {int(on_read)} {int(on_write)} {resp}\n")
        # a power switch that stops answering at the given request edge of its quadrant
        for direction, quad, edge in case.get("pwr_stuck", []):
            f.write(f"pwr_stuck_{direction} {int(quad)} {int(edge)}\n")
    return meta


def within_budget(case):
    """Every descriptor of each job that the case names as charged below its budget."""
    found = set()
    specs = {spec["ctx"]: spec["descriptors"] for spec in case["contexts"]}
    for named in case.get("within_budget", []):
        ctx, index = named["ctx"], named["index"]
        if named.get("point") not in ("retired", "arrival"):
            raise ValueError(f"ctx {ctx} descriptor {index}: within_budget needs a point, retired or arrival")
        first = index
        while first > 0 and "eoj" not in specs[ctx][first - 1].get("flags", []):
            first -= 1
        last = index
        while last + 1 < len(specs[ctx]) and "eoj" not in specs[ctx][last].get("flags", []):
            last += 1
        found |= {(ctx, i) for i in range(first, last + 1)}
    return found


def fixed_checks(case, contexts, engine, irq_enable, err_enable, config=mm.FULL):
    """Register, interrupt and memory checks of a case whose outcome the model knows."""
    checks = []
    for context, descs in contexts:
        checks.append(f"expect_ctx {context.ctx} CONSUMER 0xffff 0x{context.consumer:x}")
        if context.consumer:
            checks.append(f"expect_ctx {context.ctx} STATUS 0xff00 0x{context.last_status << 8:x}")
        checks.append(f"expect_ctx {context.ctx} JOBS 0xffffffff 0x{context.jobs:x}")
    err_care = case.get("err_care", 0xF)
    if err_care & mm.ERR_BUDGET_OVERRUN and engine.unsure_overrun and not engine.err_status & mm.ERR_BUDGET_OVERRUN:
        raise ValueError("a budget may or may not pass, so ERR_STATUS[0] must be left out of err_care")
    checks.append(f"expect IRQ_STATUS 0xffffffff 0x{engine.irq_status:x}")
    checks.append(f"expect ERR_STATUS 0x{err_care:x} 0x{engine.err_status & err_care:x}")
    for s in sorted({int(s) for s in case.get("sems", {})} | case_sems(case, config)):
        checks.append(f"expect_sem {s} 0xffffffff 0x{engine.sems[s]:x}")
    groups = (config.num_ctx + 7) // 8
    irq_lines = sum(1 << g for g in range(groups) if ((engine.irq_status & irq_enable) >> (8 * g)) & 0xFF)
    err_line = 1 if engine.err_status & err_enable & err_care else 0
    err_line_care = 1 if (err_enable & ~err_care & 0xF) == 0 or err_line else 0
    checks.append(f"check_irq 0x{irq_lines:x} {err_line} {err_line_care}")
    checks.append("check_mem")
    capture = error_capture(engine)
    if capture is not None:
        checks.append(f"expect ERR_CAPTURE 0x{capture[0]:x} 0x{capture[1]:x}")
    checks.append("reg IRQ_STATUS 0xffffffff")
    checks.append(f"reg ERR_STATUS 0x{case.get('err_clear', 0xF):x}")
    checks.append("wait 8")
    checks.append("check_irq 0x0 0 1")
    checks.append("expect IRQ_STATUS 0xffffffff 0x0")
    return checks


def observed_checks(case, contexts, engine, irq_enable, config=mm.FULL):
    """Checks of a case in which timing decides between permitted outcomes (aborts at random
    cycles, budgets). What does not depend on the outcome is checked in the run, and the rest is
    sampled and dumped for the check against the model after the run."""
    checks = []
    for context, descs in contexts:
        checks.append(f"expect_ctx {context.ctx} CONSUMER 0xffff 0x{context.consumer:x}")
        checks.append(f"expect_ctx {context.ctx} JOBS 0xffffffff 0x{context.jobs:x}")
    checks.append(f"expect IRQ_STATUS 0xffffffff 0x{engine.irq_status:x}")
    for s in sorted({int(s) for s in case.get("sems", {})} | case_sems(case, config)):
        checks.append(f"expect_sem {s} 0xffffffff 0x{engine.sems[s]:x}")
    groups = (config.num_ctx + 7) // 8
    irq_lines = sum(1 << g for g in range(groups) if ((engine.irq_status & irq_enable) >> (8 * g)) & 0xFF)
    checks.append(f"check_irq 0x{irq_lines:x} 0 0")
    # the discipline model refuses a context read within a few dozen cycles of its last change
    checks.append("wait 64")
    for context, descs in contexts:
        checks.append(f"sample_ctx {context.ctx} STATUS")
        checks.append(f"sample_ctx {context.ctx} RESUME")
    for name in ("ERR_STATUS", "ERR_CAPTURE", "ERR_ADDR_HI", "STATUS"):
        checks.append(f"sample {name}")
    checks.append("dump_mem")
    checks.append("reg IRQ_STATUS 0xffffffff")
    checks.append("reg ERR_STATUS 0xf")
    checks.append("wait 8")
    checks.append("check_irq 0x0 0 1")
    checks.append("expect IRQ_STATUS 0xffffffff 0x0")
    # with nothing pending the engine accepts a Q-channel request once every quadrant is off
    checks.append("qreq accept 64")
    checks.append("expect STATUS 0x1 0x0")
    for context, descs in contexts:
        checks.append(f"expect_ctx {context.ctx} STATUS 0x73 0x0")
    return checks


def error_capture(engine):
    """Mask and value of ERR_CAPTURE, or None when failures of several contexts race for it."""
    if not engine.captured:
        return 0x80000000, 0
    if len({ctx for ctx, _, _ in engine.captured}) > 1:
        return None
    ctx, index, status = engine.captured[0]
    return 0x9FFFFFFF, 0x80000000 | (ctx << 24) | (status << 16) | index


def tile_count(d, dim=mm.ARRAY_DIM):
    """Output tiles of a GEMM, each K chunk counted as a tile."""
    tile_rows = dim if d["shape"] == mm.SHAPE_FULL else dim // 2
    tile_cols = dim // 2 if d["shape"] == mm.SHAPE_QUARTER else dim
    return (mm.ceil_div(d["m"], tile_rows) * mm.ceil_div(d["n"], tile_cols)
            * mm.ceil_div(d["k"], mm.kc_effective(d)))


def gemm_tiles(contexts, engine, config=mm.FULL):
    """Per context, the tile count and MACs of every GEMM that the model executed, in ring order."""
    status = {(ctx, index): record & 0xFF for ctx, index, record in engine.records}
    out = {}
    for context, descs in contexts:
        out[context.ctx] = [[tile_count(d, config.array_dim), d["m"] * d["n"] * d["k"]] for index, d in enumerate(descs)
                            if d["type"] == mm.DESC_GEMM and status.get((context.ctx, index)) == mm.ST_OK]
    return out


def assign_windows(specs, built, config=mm.FULL):
    """Disjoint windows for enabled contexts, each sized for its largest GEMM."""
    half = config.spad_half_lines
    taken = [tuple(spec["window"]) for spec in specs if "window" in spec]
    cursor = 0
    windows = []
    for spec, descs in zip(specs, built):
        if "window" in spec:
            windows.append(tuple(spec["window"]))
            continue
        need = 64
        for d in descs:
            if d["type"] == mm.DESC_GEMM and mm.decode_check(d, (0, half), config) is None:
                need = max(need, *mm.window_lines_needed(d, config.array_dim))
        need = (need + 63) & ~63
        while any(cursor < first + lines and first < cursor + need for first, lines in taken):
            cursor = max(first + lines for first, lines in taken if cursor < first + lines and first < cursor + need)
        if cursor + need > half:
            raise ValueError(f"windows of the case do not fit in {half} lines")
        windows.append((cursor, need))
        taken.append((cursor, need))
        cursor += need
    return windows


def case_sems(case, config=mm.FULL):
    used = set()
    for spec in case["contexts"]:
        for d in spec["descriptors"]:
            if d["type"] in ("signal", "wait") and d.get("sem", 0) < config.num_sem:
                used.add(d.get("sem", 0))
    return used


def line_hex(data):
    return int.from_bytes(bytes(data), "little")


def write_init(memory, path):
    with open(path, "w") as f:
        for number in sorted(memory.pages):
            page = memory.pages[number]
            for offset in range(0, mm.Memory.PAGE, mm.LINE_BYTES):
                chunk = page[offset:offset + mm.LINE_BYTES]
                if chunk.any():
                    f.write(f"{(number * mm.Memory.PAGE + offset) >> 5:x} {line_hex(chunk):064x}\n")


def write_expect(initial, final, engine, path):
    """Expected lines with a compare mask and a mask of bytes the engine may write."""
    numbers = sorted(set(initial.pages) | set(final.pages) | set(engine.writable.pages))
    record_slots = {}
    for ctx, index, _ in engine.records:
        slot = engine.contexts[ctx].slot_addr(index)
        record_slots[slot + mm.RECORD_OFFSET + 4] = 4
        if engine.contexts[ctx].expected_miss(index) == "either":
            record_slots[slot + mm.RECORD_OFFSET + 1] = 1
    with open(path, "w") as f:
        for number in numbers:
            base = number * mm.Memory.PAGE
            data = final.read(base, mm.Memory.PAGE)
            writable = engine.writable.get(base, mm.Memory.PAGE)
            dont_care = engine.dont_care.get(base, mm.Memory.PAGE)
            for addr, size in record_slots.items():
                if base <= addr < base + mm.Memory.PAGE:
                    dont_care[addr - base:addr - base + size] = True
            for offset in range(0, mm.Memory.PAGE, mm.LINE_BYTES):
                line = slice(offset, offset + mm.LINE_BYTES)
                if not data[line].any() and not writable[line].any():
                    continue
                compare = sum(1 << i for i in range(mm.LINE_BYTES) if not dont_care[offset + i])
                write = sum(1 << i for i in range(mm.LINE_BYTES) if writable[offset + i])
                f.write(f"{(base + offset) >> 5:x} {line_hex(data[line]):064x} {compare:08x} {write:08x}\n")


def write_either(engine, path):
    """Bytes that may also hold their earlier value, as line, earlier data and byte mask."""
    with open(path, "w") as f:
        for number in sorted(engine.either.pages):
            base = number * mm.Memory.PAGE
            either = engine.either.get(base, mm.Memory.PAGE)
            data = engine.before.read(base, mm.Memory.PAGE)
            for offset in range(0, mm.Memory.PAGE, mm.LINE_BYTES):
                mask = sum(1 << i for i in range(mm.LINE_BYTES) if either[offset + i])
                if mask:
                    f.write(f"{(base + offset) >> 5:x} {line_hex(data[offset:offset + mm.LINE_BYTES]):064x} "
                            f"{mask:08x}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("out_dir")
    args = parser.parse_args()
    with open(args.case) as f:
        case = json.load(f)
    expand(case, args.out_dir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
