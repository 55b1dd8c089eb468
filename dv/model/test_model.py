import bisect
import functools
import math
import os
from fractions import Fraction
import sys
import tempfile

import ml_dtypes
import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import mar_case  # noqa: E402
import mar_model as mm  # noqa: E402
import sched_model  # noqa: E402

failures = []
counted = [0]


def check(condition, text):
    counted[0] += 1
    if not condition:
        failures.append(text)


def python_post(acc, d, bias, mult, shift):
    """Per-element integer post-processing with Python integers."""
    x = acc
    if d["bias_en"]:
        x = ((x + bias + (1 << 31)) % (1 << 32)) - (1 << 31)
    if d["scale_en"]:
        p = x * mult
        x = p if shift == 0 else (p + (1 << (shift - 1))) // (1 << shift)
    if d["relu"]:
        x = max(x, 0)
    if d["clamp_en"]:
        x = min(max(x, d["clamp_min"]), d["clamp_max"])
    lo, hi = (-128, 127) if d["fmt_out"] == mm.OUT_INT8 else (-(1 << 31), (1 << 31) - 1)
    return min(max(x, lo), hi)


def pack_int4_rows(rows, rng):
    """Pack signed nibbles two per byte by hand, with a random pad nibble on odd rows."""
    count = rows.shape[1]
    out = np.zeros((rows.shape[0], (count + 1) // 2), dtype=np.uint8)
    for r in range(rows.shape[0]):
        for c in range(count):
            nibble = int(rows[r, c]) & 0xF
            out[r, c // 2] |= nibble << (4 * (c % 2))
        if count % 2:
            out[r, -1] |= int(rng.integers(0, 16)) << 4
    return out


def stored(values, fmt, rng):
    if fmt == mm.FMT_INT4:
        return pack_int4_rows(values, rng)
    return np.ascontiguousarray(values).view(np.uint8)


def make_gemm(rng, memory, m, n, k, trans_a, trans_b, fmt_out, options, fmt_a=mm.FMT_INT8, fmt_b=mm.FMT_INT8):
    a_top = 8 if fmt_a == mm.FMT_INT4 else 128
    b_top = 8 if fmt_b == mm.FMT_INT4 else 128
    a = rng.integers(-a_top, a_top, size=(m, k)).astype(np.int8)
    b = rng.integers(-b_top, b_top, size=(k, n)).astype(np.int8)
    a_rows = stored(a.T if trans_a else a, fmt_a, rng)
    b_rows = stored(b.T if trans_b else b, fmt_b, rng)
    base = 0x12_0000_0000 + int(rng.integers(0, 4096))
    d = {"type": mm.DESC_GEMM, "flags": mm.FLAG_END_OF_JOB, "fmt_a": fmt_a, "fmt_b": fmt_b, "fmt_out": fmt_out,
         "trans_a": trans_a, "trans_b": trans_b, "m": m, "n": n, "k": k, "mb": 1, "nb": 1}
    d.update(options)
    d["a"], d["a_stride"] = base, a_rows.shape[1] + int(rng.integers(0, 9))
    d["b"], d["b_stride"] = base + 0x100000 + 3, b_rows.shape[1] + int(rng.integers(0, 9))
    d["c"], d["c_stride"] = base + 0x200000 + 5, n * mm.out_bytes(fmt_out) + int(rng.integers(0, 9))
    d["bias"], d["scale"] = base + 0x300000 + 1, base + 0x400000 + 2
    # garbage between rows must not reach the result
    memory.write(d["a"], rng.integers(0, 256, size=a_rows.shape[0] * d["a_stride"]).astype(np.uint8))
    memory.write(d["b"], rng.integers(0, 256, size=b_rows.shape[0] * d["b_stride"]).astype(np.uint8))
    memory.write_rows(d["a"], d["a_stride"], a_rows)
    memory.write_rows(d["b"], d["b_stride"], b_rows)
    bias = rng.integers(-(1 << 31), 1 << 31, size=n)
    mult = rng.integers(-(1 << 15), 1 << 15, size=n)
    shift = rng.integers(0, 32, size=n)
    memory.write(d["bias"], bias.astype("<i4").view(np.uint8))
    memory.write(d["scale"], ((mult & 0xFFFF) | (shift << 16)).astype("<u4").view(np.uint8))
    return d, a, b, bias, mult, shift


def run_one(memory, descriptors, window=(0, mm.SPAD_HALF_LINES), sems=None, errors=(), aborts=None,
            control=mm.CTX_CONTROL_ENABLE, budget=0):
    engine = mm.Engine(memory, errors, aborts)
    context = mm.Context(0, 0x4000_0000, 4, window, control=control, budget=budget)
    engine.add_context(context)
    if sems:
        engine.sems[:len(sems)] = sems
    for i, d in enumerate(descriptors):
        for w, value in enumerate(mm.encode_descriptor(d)):
            memory.write32(context.slot_addr(i) + 4 * w, value)
    engine.doorbell(0, len(descriptors))
    engine.run()
    return engine, context


def records(engine):
    return [(index, record & 0xFF) for _, index, record in engine.records]


def test_integer_gemm():
    for fmt_a, fmt_b, shapes in ((mm.FMT_INT8, mm.FMT_INT8, [(1, 1, 1), (3, 5, 7), (33, 31, 32), (17, 40, 65)]),
                                 (mm.FMT_INT8, mm.FMT_INT4, [(1, 1, 1), (5, 3, 7), (9, 17, 33)]),
                                 (mm.FMT_INT4, mm.FMT_INT4, [(1, 1, 1), (7, 5, 3), (17, 9, 45)])):
        integer_gemm(fmt_a, fmt_b, shapes)


def integer_gemm(fmt_a, fmt_b, shapes):
    rng = np.random.default_rng(3 + fmt_a + 2 * fmt_b)
    option_sets = [
        {},
        {"relu": 1},
        {"bias_en": 1, "scale_en": 1},
        {"bias_en": 1, "scale_en": 1, "relu": 1, "clamp_en": 1, "clamp_min": -50, "clamp_max": 90},
        {"clamp_en": 1, "clamp_min": 100, "clamp_max": -100},
    ]
    for m, n, k in shapes:
        for trans_a in (0, 1):
            for trans_b in (0, 1):
                for fmt_out in (mm.OUT_INT8, mm.OUT_INT32):
                    for options in option_sets:
                        memory = mm.Memory()
                        d, a, b, bias, mult, shift = make_gemm(rng, memory, m, n, k, trans_a, trans_b,
                                                               fmt_out, options, fmt_a, fmt_b)
                        if k > 1 and fmt_b == mm.FMT_INT8:
                            # integer sums wrap, so a K chunk must not change the result
                            d["kc"] = k // 2
                        engine, _ = run_one(memory, [d])
                        check(records(engine) == [(0, mm.ST_OK)], f"gemm {fmt_a}x{fmt_b} {m}x{n}x{k} status")
                        full = dict({"bias_en": 0, "scale_en": 0, "relu": 0, "clamp_en": 0}, **d)
                        ob = mm.out_bytes(fmt_out)
                        for i in range(m):
                            row = memory.read(d["c"] + i * d["c_stride"], n * ob)
                            got = row.view(np.int8 if ob == 1 else "<i4")
                            for j in range(n):
                                acc = sum(int(a[i, x]) * int(b[x, j]) for x in range(k))
                                want = python_post(acc, full, int(bias[j]), int(mult[j]), int(shift[j]))
                                if int(got[j]) != want:
                                    check(False, f"gemm {fmt_a}x{fmt_b} {m}x{n}x{k} ta={trans_a} tb={trans_b} "
                                                 f"out={fmt_out} {options} at ({i},{j}): {int(got[j])} != {want}")
                                    return


def test_round_shift():
    cases = [(3, 1, 2), (-3, 1, -1), (6, 2, 2), (-6, 2, -1), (5, 2, 1), (-5, 2, -1), (7, 0, 7),
             ((1 << 46) - 1, 31, 1 << 15), (-(1 << 46), 31, -(1 << 15))]
    for p, s, want in cases:
        got = int(mm.round_shift(np.array([p], dtype=np.int64), np.array([s]))[0])
        check(got == want, f"round_shift({p}, {s}) = {got}, expected {want}")


def test_bias_wrap():
    d = {"bias_en": 1, "scale_en": 0, "relu": 0, "clamp_en": 0, "fmt_out": mm.OUT_INT32}
    out = mm.post_int(np.array([[0x7FFFFFF0]], dtype=np.int64), d, np.array([0x20]), np.ones(1, np.int64),
                      np.zeros(1, np.int64))
    check(int(out[0, 0]) == -(1 << 31) + 0x10, "bias add wraps modulo 2^32")


def test_decode_checks():
    base = {"type": mm.DESC_GEMM, "m": 4, "n": 4, "k": 4, "mb": 1, "nb": 1, "flags": 0, "fmt_a": 0, "fmt_b": 0,
            "fmt_out": 0, "shape": 0, "kc": 0, "sem": 0, "trans_a": 0, "trans_b": 0}
    window = (0, mm.SPAD_HALF_LINES)
    check(mm.decode_check(base, window) is None, "plain GEMM decodes")
    bad = [
        {"type": 4}, {"type": 255}, {"m": 0}, {"n": 0}, {"k": 0}, {"mb": 0}, {"nb": 0}, {"shape": 3},
    ]
    for change in bad:
        check(mm.decode_check(dict(base, **change), window) == mm.ST_DECODE_ERROR, f"decode error for {change}")

    # modes and output formats, written out from the table of modes
    int8, int4, e4m3, e5m2 = mm.FMT_INT8, mm.FMT_INT4, mm.FMT_E4M3, mm.FMT_E5M2
    allowed = {(int8, int8): {0, 1}, (int8, int4): {0, 1}, (int4, int4): {0, 1}}
    for fp_a in (e4m3, e5m2):
        for fp_b in (e4m3, e5m2):
            allowed[(fp_a, fp_b)] = {2, 3, 4}
    for fmt_a in range(4):
        for fmt_b in range(4):
            for fmt_out in range(8):
                for shape in range(3):
                    d = dict(base, fmt_a=fmt_a, fmt_b=fmt_b, fmt_out=fmt_out, shape=shape)
                    good = fmt_out in allowed.get((fmt_a, fmt_b), set())
                    got = mm.decode_check(d, window)
                    check(got == (None if good else mm.ST_DECODE_ERROR),
                          f"mode a={fmt_a} b={fmt_b} out={fmt_out} shape={shape} gives {got}")

    check(mm.decode_check(dict(base, k=64, kc=32), window) is None, "Kc below K is accepted")
    int4 = mm.FMT_INT4
    odd = dict(base, fmt_a=int4, fmt_b=int4, k=65, kc=33)
    check(mm.decode_check(odd, window) == mm.ST_DECODE_ERROR, "odd Kc with K-contiguous INT4 A")
    check(mm.decode_check(dict(odd, trans_a=1), window) is None, "odd Kc with INT4 stored one row per k")
    check(mm.decode_check(dict(odd, trans_a=1, trans_b=1), window) == mm.ST_DECODE_ERROR,
          "odd Kc with K-contiguous INT4 B")
    check(mm.decode_check(dict(odd, kc=32), window) is None, "even Kc with K-contiguous INT4")
    check(mm.decode_check(dict(odd, kc=65), window) is None, "Kc equal to K with K-contiguous INT4")
    check(mm.decode_check(dict(base, k=64, kc=64), window) is None, "Kc equal to K is accepted")
    check(mm.decode_check(dict(base, k=64, kc=100), window) is None, "Kc above K is accepted")
    check(mm.decode_check(base, (8000, 193)) == mm.ST_DECODE_ERROR, "window past the half")
    check(mm.decode_check(base, (8000, 192)) is None, "window at the end of the half")
    check(mm.decode_check(base, (0, 31)) == mm.ST_DECODE_ERROR, "B panel larger than window")
    check(mm.decode_check({"type": mm.DESC_SEM_WAIT, "sem": 32}, window) == mm.ST_DECODE_ERROR, "semaphore range")
    check(mm.decode_check({"type": mm.DESC_SEM_SIGNAL, "sem": 31}, window) is None, "last semaphore")
    bench = dict(base, m=256, n=256, k=1024, mb=1, nb=8)
    check(mm.window_lines_needed(bench) == (2624, 8192), f"benchmark window {mm.window_lines_needed(bench)}")

    # small configuration: 32 KiB, so a half holds 512 lines, on a 4x4 array
    small = mm.CONFIGS["small"]
    check(small.spad_half_lines == 512, f"small half of {small.spad_half_lines} lines")
    # full, Kl 2, A 2 x 4 x 2, out 2 x 4 x 1, vectors 2, B stored K x N takes a line per k: 32 x 2
    tiny = dict(base, m=12, n=12, k=40)
    got = mm.window_lines_needed(tiny, small.array_dim)
    check(got == (26, 64), f"small window lines {got}")
    check(mm.decode_check(tiny, (449, 64), small) == mm.ST_DECODE_ERROR, "small window one line past its half")
    check(mm.decode_check(tiny, (448, 64), small) is None, "small window at the end of its half")
    check(mm.decode_check(tiny, (449, 256)) is None, "a window past 512 lines in the shipped configuration")
    check(mm.decode_check({"type": mm.DESC_SEM_WAIT, "sem": 4}, (0, 64), small) == mm.ST_DECODE_ERROR,
          "small semaphore range")

    # window sizes worked by hand from the rule (lower half, upper half)
    worked = [
        # full, Kl 2, A 128, out 192, vectors 12, partial sums 2 x 32 x 12
        (dict(base, k=100, kc=40, mb=2, nb=3), (1432, 192)),
        # quarter, Kl 2, A 32, out 16 x 1, vectors 4, B stored K x N takes a line per k: 2 x 32 x 2
        (dict(base, fmt_a=e4m3, fmt_b=e4m3, fmt_out=mm.OUT_E4M3, shape=mm.SHAPE_QUARTER, k=64, nb=2), (104, 128)),
        # same with B stored N x K: 2 x 16 x 2
        (dict(base, fmt_a=e4m3, fmt_b=e4m3, fmt_out=mm.OUT_E4M3, shape=mm.SHAPE_QUARTER, k=64, nb=2, trans_b=1),
         (104, 64)),
        # half with A stored K x M, a line per k: A 2 x 32 x 2, out 2 x 16 x 1, vectors 8
        (dict(base, shape=mm.SHAPE_HALF, k=64, trans_a=1), (168, 64)),
        # half, Kl 1, A 48, out 48 x 4, vectors 4, partial sums 3 x 16 x 4
        (dict(base, fmt_a=e5m2, fmt_b=e4m3, fmt_out=mm.OUT_FP32, shape=mm.SHAPE_HALF, k=33, kc=32, mb=3),
         (680, 32)),
        # INT4 uses the same Kl: full, K 65 gives Kl 3
        (dict(base, fmt_a=int4, fmt_b=int4, k=65, nb=2), (2 * 96 + 2 * 64 + 2 * 8, 192)),
    ]
    for d, want in worked:
        got = mm.window_lines_needed(d)
        check(got == want, f"window lines {got}, expected {want}")
        need = max(want)
        check(mm.decode_check(d, (100, need)) is None, f"window of exactly {need} lines fits")
        check(mm.decode_check(d, (100, need - 1)) == mm.ST_DECODE_ERROR, f"window of {need - 1} lines fails")


def test_tile_count():
    base = {"m": 100, "n": 70, "k": 45, "kc": 0, "shape": mm.SHAPE_FULL}
    worked = [({}, 12), ({"shape": mm.SHAPE_HALF}, 21), ({"shape": mm.SHAPE_QUARTER}, 35),
              ({"m": 64, "n": 64, "k": 100, "kc": 33}, 16), ({"kc": 45}, 12), ({"kc": 1}, 540)]
    for change, want in worked:
        got = mar_case.tile_count(dict(base, **change))
        check(got == want, f"tiles of {change}: {got}, expected {want}")


def test_skipped_and_semaphores():
    memory = mm.Memory()
    rng = np.random.default_rng(5)
    good, *_ = make_gemm(rng, memory, 4, 4, 4, 0, 0, mm.OUT_INT8, {})
    descs = [
        dict(good, m=0, flags=0),
        dict(good, flags=0),
        {"type": mm.DESC_SEM_SIGNAL, "sem": 3, "flags": 0},
        {"type": mm.DESC_NOP, "flags": mm.FLAG_END_OF_JOB | mm.FLAG_IRQ},
        dict(good, flags=mm.FLAG_END_OF_JOB),
        {"type": mm.DESC_SEM_WAIT, "sem": 3, "target": 2, "flags": mm.FLAG_END_OF_JOB},
        {"type": 9, "flags": mm.FLAG_END_OF_JOB},
        {"type": mm.DESC_NOP, "flags": mm.FLAG_END_OF_JOB},
    ]
    engine, context = run_one(memory, descs, sems=[0, 0, 0, 1])
    want = [(0, mm.ST_DECODE_ERROR), (1, mm.ST_SKIPPED), (2, mm.ST_SKIPPED), (3, mm.ST_SKIPPED), (4, mm.ST_OK),
            (5, mm.ST_OK), (6, mm.ST_DECODE_ERROR), (7, mm.ST_OK)]
    check(records(engine) == want, f"skip propagation {records(engine)}")
    check(engine.sems[3] == 2, "skipped SEM_SIGNAL still increments")
    check(engine.err_status == mm.ERR_DECODE, "decode error sets ERR_STATUS[3]")
    check(engine.irq_status == 1, "IRQ flag of a skipped descriptor sets the pending bit")
    check(context.consumer == 8, "consumer index")

    memory = mm.Memory()
    engine, context = run_one(memory, [{"type": mm.DESC_SEM_WAIT, "sem": 1, "target": 0x80000005, "flags": 1}],
                              sems=[0, 5])
    check(context.consumer == 0, "wait blocks until (counter - target) mod 2^32 < 2^31")
    memory = mm.Memory()
    engine, context = run_one(memory, [{"type": mm.DESC_SEM_WAIT, "sem": 1, "target": 0xFFFFFFFE, "flags": 1}],
                              sems=[0, 3])
    check(context.consumer == 1, "wait target compares wrap-safe")


def test_dma_error():
    memory = mm.Memory()
    rng = np.random.default_rng(9)
    d, *_ = make_gemm(rng, memory, 8, 8, 8, 0, 0, mm.OUT_INT8, {})
    d["flags"] = 0
    after = dict(d, flags=mm.FLAG_END_OF_JOB)
    engine, _ = run_one(memory, [d, after, dict(d, flags=mm.FLAG_END_OF_JOB)], errors=[(d["a"], d["a"] + 1)])
    check(records(engine)[:2] == [(0, mm.ST_DMA_ERROR), (1, mm.ST_SKIPPED)], "DMA error then SKIPPED")
    check(engine.err_status == mm.ERR_DMA, "DMA error sets ERR_STATUS[2]")


def test_aborts():
    memory = mm.Memory()
    rng = np.random.default_rng(13)
    d, a, b, *_ = make_gemm(rng, memory, 8, 8, 40, 0, 0, mm.OUT_INT32, {})
    other, *_ = make_gemm(rng, memory, 4, 4, 4, 0, 0, mm.OUT_INT8, {})
    other["c"] += 0x800000
    old = memory.read_rows(d["c"], d["c_stride"], 8, 32).copy()
    signal = {"type": mm.DESC_SEM_SIGNAL, "sem": 2, "flags": 0}
    descs = [dict(d, flags=0), signal, dict(other, flags=mm.FLAG_END_OF_JOB | mm.FLAG_IRQ),
             dict(other, flags=mm.FLAG_END_OF_JOB)]
    engine, context = run_one(memory, descs, aborts={(0, 0): mm.ST_SW_ABORT})
    want = [(0, mm.ST_SW_ABORT), (1, mm.ST_SKIPPED), (2, mm.ST_SKIPPED), (3, mm.ST_OK)]
    check(records(engine) == want, f"software abort then SKIPPED to the end of the job {records(engine)}")
    check(engine.err_status == 0 and not engine.captured, "a software abort sets no error and is not captured")
    check(engine.sems[2] == 1, "a SEM_SIGNAL skipped after an abort still increments")
    check(engine.irq_status == 1, "the IRQ flag of a skipped descriptor after an abort sets the pending bit")
    either = engine.either.get(d["c"], 32)
    check(either.all() and (engine.before.read(d["c"], 32) == old[0]).all(),
          "an aborted GEMM's output may keep its earlier bytes")
    full = (a.astype(np.int64) @ b.astype(np.int64)).astype("<i4").view(np.uint8)
    check((memory.read(d["c"], 32) == full[0]).all(), "or hold its uninterrupted result")
    check(not engine.either.get(other["c"], 4).any(), "a skipped GEMM's output is not in the either set")

    # the k-steps alone pass the budget: 2 x 2 tiles of 1,024 k-steps against 3,000 cycles
    memory = mm.Memory()
    big, *_ = make_gemm(rng, memory, 64, 64, 1024, 0, 0, mm.OUT_INT8, {"shape": mm.SHAPE_FULL, "kc": 0})
    check(mm.min_run_cycles(big) == 4096, "fewest running cycles of a GEMM")
    check(mm.min_run_cycles(dict(big, fmt_a=mm.FMT_INT4, fmt_b=mm.FMT_INT4, kc=33)) == 4 * (31 * 17 + 1),
          "INT4 x INT4 takes two k per k-step in every chunk")
    small = dict(big, m=4, n=4, k=4, flags=mm.FLAG_END_OF_JOB)
    descs = [dict(big, flags=0), dict(small, flags=mm.FLAG_END_OF_JOB), small]
    engine, _ = run_one(memory, descs, control=mm.CTX_CONTROL_ENABLE | mm.CTX_CONTROL_OVERRUN_ABORT, budget=3000)
    check(records(engine) == [(0, mm.ST_BUDGET_ABORT), (1, mm.ST_SKIPPED), (2, mm.ST_OK)],
          f"overrun abort of the running GEMM {records(engine)}")
    check(engine.err_status == mm.ERR_BUDGET_OVERRUN, "an overrun sets ERR_STATUS[0]")
    check(engine.captured == [(0, 0, mm.ST_BUDGET_ABORT)], "BUDGET_ABORT is captured")
    memory = mm.Memory()
    big, *_ = make_gemm(rng, memory, 64, 64, 1024, 0, 0, mm.OUT_INT8, {"shape": mm.SHAPE_FULL, "kc": 0})
    engine, _ = run_one(memory, [big], budget=3000)
    check(records(engine) == [(0, mm.ST_OK)] and engine.err_status == mm.ERR_BUDGET_OVERRUN,
          "without OVERRUN_ABORT the overrun only sets ERR_STATUS[0]")
    try:
        run_one(mm.Memory(), [dict(small, flags=0), dict(big, flags=mm.FLAG_END_OF_JOB)],
                control=mm.CTX_CONTROL_ENABLE | mm.CTX_CONTROL_OVERRUN_ABORT, budget=3000)
        check(False, "an overrun that may fall in an earlier descriptor must be named by the case")
    except ValueError:
        check(True, "")

    # one tile of 1,024 k-steps: the count starts with that tile, so the overrun lets it finish
    memory = mm.Memory()
    one, *_ = make_gemm(rng, memory, 32, 32, 1024, 0, 0, mm.OUT_INT8, {"shape": mm.SHAPE_FULL, "kc": 0})
    engine, _ = run_one(memory, [one], control=mm.CTX_CONTROL_ENABLE | mm.CTX_CONTROL_OVERRUN_ABORT, budget=500)
    check(records(engine) == [(0, mm.ST_OK)] and engine.err_status == mm.ERR_BUDGET_OVERRUN,
          f"an overrun in the only tile of a one-tile job completes it {records(engine)}")


def test_abort_case():
    """Expansion of an aborted case: records, either file and ERR_CAPTURE."""
    case = {"name": "t", "seed": 3, "aborts": [{"ctx": 2, "index": 0}],
            "contexts": [{"ctx": 2, "descriptors": [{"type": "gemm", "m": 8, "n": 8, "k": 8, "flags": []},
                                                    {"type": "gemm", "m": 8, "n": 8, "k": 8, "flags": ["eoj"]}]}]}
    with tempfile.TemporaryDirectory() as out:
        mar_case.expand(case, out)
        with open(os.path.join(out, "either.hex")) as f:
            lines = f.read().split()
        with open(os.path.join(out, "stim.txt")) as f:
            stim = f.read()
    check(len(lines) >= 3, "either.hex lists the aborted GEMM's output")
    check("expect ERR_CAPTURE 0x80000000 0x0" in stim, "no capture after a software abort")
    check("expect_ctx 2 STATUS 0xff00 0x500" in stim, "last record of the aborted job is SKIPPED")


def test_record_miss():
    """DEADLINE_MISS given for single descriptors in place of the context's setting."""
    wait = {"type": "wait", "sem": 0, "target": 0, "flags": ["eoj"]}
    case = {"name": "t", "seed": 3,
            "contexts": [{"ctx": 1, "deadline_miss": "either",
                          "descriptors": [dict(wait, deadline_miss=True), dict(wait, deadline_miss=False),
                                          dict(wait)]}]}
    with tempfile.TemporaryDirectory() as out:
        mar_case.expand(case, out)
        with open(os.path.join(out, "expect.hex")) as f:
            lines = {int(words[0], 16): words[1:] for words in (line.split() for line in f)}
    seen = []
    for index in range(3):
        addr = 0x4000_0000 + mm.DESC_BYTES * index + mm.RECORD_OFFSET + 1
        data, compare, _ = lines[addr >> 5]
        offset = addr & 31
        seen.append((int(data, 16) >> (8 * offset) & 0xFF, int(compare, 16) >> offset & 1))
    check(seen == [(1, 1), (0, 1), (0, 0)], f"record DEADLINE_MISS byte and compare bit {seen}")


def test_int4_unpack():
    raw = np.array([[0x21, 0xF3, 0x08]], dtype=np.uint8)
    got = mm.unpack_int4(raw, 5).tolist()
    check(got == [[1, 2, 3, -1, -8]], f"INT4 unpack with odd K {got}")


def f32(x):
    """Round a Python float (float64) to binary32; exact for one add or multiply of binary32 values."""
    return float(np.float32(x))


def fp8_value(code, fmt):
    """Decode one FP8 code from its fields."""
    exp_bits, frac_bits, bias = (4, 3, 7) if fmt == mm.FMT_E4M3 else (5, 2, 15)
    sign = -1.0 if code & 0x80 else 1.0
    exponent = (code >> frac_bits) & ((1 << exp_bits) - 1)
    fraction = code & ((1 << frac_bits) - 1)
    if fmt == mm.FMT_E4M3 and code & 0x7F == 0x7F:
        return math.nan
    if fmt == mm.FMT_E5M2 and exponent == 31:
        return sign * math.inf if fraction == 0 else math.nan
    if exponent == 0:
        return sign * fraction * 2.0 ** (1 - bias - frac_bits)
    return sign * (1 + fraction / 2 ** frac_bits) * 2.0 ** (exponent - bias)


def scalar_fp8(a_codes, b_codes, fmt_a, fmt_b, kc):
    """Scalar reference of the FP8 order, one element at a time."""
    m, k = a_codes.shape
    n = b_codes.shape[1]
    out = np.zeros((m, n), dtype=np.float64)
    chunk = k if kc == 0 or kc >= k else kc
    for i in range(m):
        for j in range(n):
            acc = None
            for start in range(0, k, chunk):
                sums = [0.0, 0.0]
                for x in range(start, min(start + chunk, k)):
                    a = fp8_value(int(a_codes[i, x]), fmt_a)
                    b = fp8_value(int(b_codes[x, j]), fmt_b)
                    if (a == 0 and math.isfinite(b)) or (b == 0 and math.isfinite(a)):
                        continue
                    if math.isnan(a) or math.isnan(b) or (a == 0 or b == 0):
                        product = math.nan
                    else:
                        product = a * b
                    parity = (x - start) & 1
                    sums[parity] = f32(sums[parity] + product) if not math.isnan(product) else math.nan
                part = f32(sums[0] + sums[1])
                acc = part if acc is None else f32(acc + part)
            out[i, j] = acc
    return out


def same_bits(got, want):
    """Compare binary32 results bit for bit, all NaNs equal."""
    got = np.asarray(got, dtype=np.float32)
    want = np.asarray(want, dtype=np.float64).astype(np.float32)
    nan_got, nan_want = np.isnan(got), np.isnan(want)
    return np.array_equal(nan_got, nan_want) and np.array_equal(
        np.where(nan_got, 0, got).view(np.uint32), np.where(nan_want, 0, want).view(np.uint32))


def test_fp8_decode():
    for fmt, kind in ((mm.FMT_E4M3, ml_dtypes.float8_e4m3fn), (mm.FMT_E5M2, ml_dtypes.float8_e5m2)):
        codes = np.arange(256, dtype=np.uint8)
        model = mm.fp8_to_f32(codes, fmt).astype(np.float64)
        fields = np.array([fp8_value(c, fmt) for c in range(256)])
        library = codes.view(kind).astype(np.float64)
        check(np.array_equal(np.isnan(model), np.isnan(fields)), f"NaN codes of format {fmt}")
        check(np.array_equal(np.isnan(model), np.isnan(library)), f"NaN codes of format {fmt} against ml_dtypes")
        real = ~np.isnan(fields)
        check(np.array_equal(model[real], fields[real]), f"decode of format {fmt} from fields")
        check(np.array_equal(model[real], library[real]), f"decode of format {fmt} against ml_dtypes")
        check(np.array_equal(np.signbit(model[real]), np.signbit(fields[real])), f"zero signs of format {fmt}")
    pairs = [(mm.FMT_E4M3, 0x7E, 448.0), (mm.FMT_E4M3, 0x01, 2.0 ** -9), (mm.FMT_E4M3, 0x08, 2.0 ** -6),
             (mm.FMT_E4M3, 0xB8, -1.0), (mm.FMT_E5M2, 0x7B, 57344.0), (mm.FMT_E5M2, 0x01, 2.0 ** -16),
             (mm.FMT_E5M2, 0x7C, math.inf), (mm.FMT_E5M2, 0xFC, -math.inf), (mm.FMT_E5M2, 0x3C, 1.0)]
    for fmt, code, value in pairs:
        got = float(mm.fp8_to_f32(np.array([code]), fmt)[0])
        check(got == value, f"code 0x{code:02x} of format {fmt} is {got}, expected {value}")


@functools.cache
def fp8_candidates(fmt, top_code):
    candidates = sorted((Fraction(fp8_value(c, fmt)), c) for c in range(top_code + 1))
    # the next value up: exponent of the largest plus one fraction step, code parity of top_code + 1
    step = candidates[-1][0] - candidates[-2][0]
    candidates.append((candidates[-1][0] + step, top_code + 1))
    return candidates


def nearest_fp8(x, fmt):
    """Brute-force output rounding: nearest of all finite codes and the next value above the
    largest, ties to the even code, then saturation to the largest finite value."""
    if math.isnan(x):
        return 0x7F if fmt == mm.FMT_E4M3 else 0x7E
    top_code = 0x7E if fmt == mm.FMT_E4M3 else 0x7B
    sign = 0x80 if math.copysign(1.0, x) < 0 else 0
    magnitude = abs(x)
    if magnitude == math.inf:
        return sign | top_code
    magnitude = Fraction(magnitude)
    candidates = fp8_candidates(fmt, top_code)
    above = bisect.bisect_left(candidates, (magnitude, -1))
    near = candidates[max(above - 1, 0):above + 1]
    best = min(near, key=lambda vc: (abs(vc[0] - magnitude), vc[1] & 1))
    code = top_code if best[1] > top_code else best[1]
    return sign | code


def test_fp8_encode():
    rng = np.random.default_rng(21)
    for fmt in (mm.FMT_E4M3, mm.FMT_E5M2):
        values = [0.0, -0.0, math.inf, -math.inf, math.nan, 1e38, -1e38, 1e-30, -1e-30]
        table = [fp8_value(c, fmt) for c in range(256)]
        finite = sorted({v for v in table if math.isfinite(v) and v >= 0})
        # every code, every midpoint and points just beside the midpoints
        for low, high in zip(finite, finite[1:]):
            middle = (low + high) / 2
            values += [low, -low, middle, -middle, float(np.nextafter(np.float32(middle), np.float32(0))),
                       float(np.nextafter(np.float32(middle), np.float32(np.inf)))]
        top = finite[-1]
        values += [top * 1.03, top * 1.07, top * 1.2, -top * 1.1]
        values += list(np.float32(rng.normal(0, 1, 2000) * 2.0 ** rng.integers(-20, 20, 2000)).astype(float))
        x = np.array(values, dtype=np.float32)
        got = mm.f32_to_fp8(x, fmt)
        want = np.array([nearest_fp8(float(v), fmt) for v in x], dtype=np.uint8)
        wrong = np.nonzero(got != want)[0]
        check(wrong.size == 0, f"FP8 output rounding of format {fmt}: " +
              ", ".join(f"{float(x[i])!r} -> 0x{got[i]:02x} not 0x{want[i]:02x}" for i in wrong[:4]))
        kind = ml_dtypes.float8_e4m3fn if fmt == mm.FMT_E4M3 else ml_dtypes.float8_e5m2
        inside = np.isfinite(x) & (np.abs(x) <= top)
        check(np.array_equal(got[inside], x[inside].astype(kind).view(np.uint8)),
              f"FP8 output rounding of format {fmt} against ml_dtypes in range")
    check(mm.f32_to_fp8(np.array([np.inf, -np.inf], dtype=np.float32), mm.FMT_E5M2).tolist() == [0x7B, 0xFB],
          "E5M2 infinities saturate")


def fp8_codes(rng, shape, fmt, special):
    codes = rng.integers(0, 256, size=shape).astype(np.uint8)
    values = mm.fp8_to_f32(codes, fmt)
    if not special:
        codes = np.where(np.isfinite(values), codes, 0x3C).astype(np.uint8)
    return codes


def test_fp8_order():
    rng = np.random.default_rng(11)
    fmts = (mm.FMT_E4M3, mm.FMT_E5M2)
    with np.errstate(invalid="ignore", over="ignore"):
        for trial in range(24):
            fmt_a, fmt_b = fmts[trial & 1], fmts[(trial >> 1) & 1]
            m, n, k = (int(v) for v in rng.integers(1, 12, 3))
            k = int(rng.integers(1, 40))
            kc = int(rng.choice([0, 1, 2, 3, k - 1 if k > 1 else 0, k, k + 3]))
            special = trial % 3 == 2
            a = fp8_codes(rng, (m, k), fmt_a, special)
            b = fp8_codes(rng, (k, n), fmt_b, special)
            if trial % 4 == 1:
                a[rng.random(a.shape) < 0.5] = rng.choice([0x00, 0x80])
            got = mm.gemm_fp8(a, b, fmt_a, fmt_b, kc)
            want = scalar_fp8(a, b, fmt_a, fmt_b, kc)
            check(same_bits(got, want), f"FP8 order trial {trial} fmt {fmt_a}x{fmt_b} {m}x{n}x{k} kc {kc}")

        # small integers keep every partial sum exact, so float64 gives the same result
        for fmt_a, fmt_b in ((mm.FMT_E4M3, mm.FMT_E4M3), (mm.FMT_E5M2, mm.FMT_E4M3), (mm.FMT_E5M2, mm.FMT_E5M2)):
            small = {fmt: [c for c in range(256) if fp8_value(c, fmt) in (-4, -3, -2, -1.5, -1, 0, 1, 1.5, 2, 3, 4)]
                     for fmt in fmts}
            a = rng.choice(small[fmt_a], size=(9, 70)).astype(np.uint8)
            b = rng.choice(small[fmt_b], size=(70, 11)).astype(np.uint8)
            exact = mm.fp8_to_f32(a, fmt_a).astype(np.float64) @ mm.fp8_to_f32(b, fmt_b).astype(np.float64)
            for kc in (0, 1, 32, 33, 69):
                check(same_bits(mm.gemm_fp8(a, b, fmt_a, fmt_b, kc), exact), f"exact sums {fmt_a}x{fmt_b} kc {kc}")


def e5m2(value):
    return int(mm.f32_to_fp8(np.array([value], dtype=np.float32), mm.FMT_E5M2)[0])


def e4m3(value):
    return int(mm.f32_to_fp8(np.array([value], dtype=np.float32), mm.FMT_E4M3)[0])


def one_sum(a_values, b_values, kc=0, fmt_a=mm.FMT_E5M2, fmt_b=mm.FMT_E5M2):
    encode = {mm.FMT_E5M2: e5m2, mm.FMT_E4M3: e4m3}
    a = np.array([[encode[fmt_a](v) if not isinstance(v, str) else int(v, 16) for v in a_values]], dtype=np.uint8)
    b = np.array([[encode[fmt_b](v) if not isinstance(v, str) else int(v, 16)] for v in b_values], dtype=np.uint8)
    with np.errstate(invalid="ignore", over="ignore"):
        return float(mm.gemm_fp8(a, b, fmt_a, fmt_b, kc)[0, 0])


def bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def test_fp8_corners():
    big = 2.0 ** 12
    # even k: 2^24 and -2^24 cancel, odd k holds 1
    check(one_sum([big, 1, -big], [big, 1, big]) == 1.0, "even and odd k accumulate apart")
    # chunk of two: 2^24 + 1 rounds to 2^24, then the second chunk cancels it
    check(one_sum([big, 1, -big], [big, 1, big], kc=2) == 0.0, "chunk sums add in order")
    check(one_sum([1, 2 ** -10], [1, 2 ** -10], kc=0) == 1.0 + 2.0 ** -20, "e + o is exact when representable")
    check(math.isnan(one_sum(["7f"], ["7c"], fmt_a=mm.FMT_E4M3)), "E4M3 NaN times E5M2 infinity")
    check(math.isnan(one_sum([0.0], ["7c"])), "zero times infinity")
    check(math.isnan(one_sum([-0.0, 1], ["7c", 1])), "negative zero times infinity")
    check(one_sum([2, 3], ["7c", 1]) == math.inf, "infinity times a finite value")
    check(one_sum([-2, 3], ["7c", 1]) == -math.inf, "infinity keeps the product sign")
    check(math.isnan(one_sum([1, 1], ["7c", "fc"])), "infinities of both signs in e and o")
    check(math.isnan(one_sum([1, 1, 1], ["7c", 1, "fc"])), "infinities of both signs in e")
    check(math.isnan(one_sum([1, 1], ["7c", "fc"], kc=1)), "infinities of both signs across chunks")
    check(math.isnan(one_sum(["ff", 0], [0, 1], fmt_a=mm.FMT_E4M3, fmt_b=mm.FMT_E4M3)), "NaN times zero")
    zero = one_sum([-0.0, 5, -0.0], [3, 0.0, -2])
    check(zero == 0 and not math.copysign(1, zero) < 0, "skipped products leave +0")
    check(bits(one_sum([1, -1], [2, 2])) == 0, "x + (-x) is +0")
    check(one_sum([2 ** -16, 2 ** -16], [2 ** -16, 2 ** -16]) == 2.0 ** -31, "subnormal inputs are exact")
    check(one_sum(["01"], ["01"], fmt_a=mm.FMT_E4M3, fmt_b=mm.FMT_E4M3) == 2.0 ** -18, "E4M3 subnormal product")

    base = {"bias_en": 0, "scale_en": 0, "relu": 0, "clamp_en": 0, "fmt_out": mm.OUT_FP32}
    one = np.ones(1, dtype=np.float32)

    def post(value, bias=0.0, scale=1.0, **change):
        d = dict(base, **change)
        acc = np.array([[value]], dtype=np.float32)
        with np.errstate(invalid="ignore", over="ignore"):
            return int(mm.post_fp(acc, d, np.float32(bias) * one, np.float32(scale) * one)[0, 0])

    check(post(math.nan) == 0x7FC00000, "NaN is written canonical")
    check(post(1.0, bias=float("nan"), bias_en=1) == 0x7FC00000, "NaN bias gives the canonical NaN")
    check(post(3e9, scale=1e30, scale_en=1) == 0x7F800000, "FP32 overflow to infinity")
    check(post(3e9, scale=-1e30, scale_en=1) == 0xFF800000, "FP32 overflow to negative infinity")
    check(post(3e38, bias=3e38, bias_en=1) == 0x7F800000, "bias add overflows")
    check(post(0.0, scale=-2.0, scale_en=1) == 0x80000000, "zero times a negative scale is -0")
    check(post(0.0, scale=-2.0, scale_en=1, relu=1) == 0, "ReLU turns -0 into +0")
    check(post(-5.0, relu=1) == 0, "ReLU of a negative value")
    check(post(math.nan, relu=1) == 0x7FC00000, "ReLU passes NaN")
    clamp = {"clamp_en": 1, "clamp_min": bits(-2.0), "clamp_max": bits(3.0)}
    check(post(-7.0, **clamp) == bits(-2.0) and post(9.0, **clamp) == bits(3.0), "clamp bounds")
    check(post(math.nan, **clamp) == 0x7FC00000, "clamp passes NaN")
    check(post(math.inf, **clamp) == bits(3.0), "clamp of infinity")
    inverted = {"clamp_en": 1, "clamp_min": bits(5.0), "clamp_max": bits(-5.0)}
    check(post(0.5, **inverted) == bits(-5.0), "minimum above maximum gives the maximum")
    check(post(1.0, bias=0.5, scale=3.0, bias_en=1, scale_en=1) == bits(4.5), "bias before scale")
    check(post(1e6, fmt_out=mm.OUT_E4M3) == 0x7E and post(-1e6, fmt_out=mm.OUT_E4M3) == 0xFE, "E4M3 saturates")
    check(post(1e6, fmt_out=mm.OUT_E5M2) == 0x7B and post(-1e6, fmt_out=mm.OUT_E5M2) == 0xFB, "E5M2 saturates")
    check(post(3e9, scale=1e30, scale_en=1, fmt_out=mm.OUT_E5M2) == 0x7B, "E5M2 infinity saturates")
    check(post(464.0, fmt_out=mm.OUT_E4M3) == 0x7E, "E4M3 tie above the largest value saturates")
    check(post(math.nan, fmt_out=mm.OUT_E4M3) == 0x7F and post(math.nan, fmt_out=mm.OUT_E5M2) == 0x7E,
          "FP8 NaN codes")
    check(post(2.0 ** -10, fmt_out=mm.OUT_E4M3) == 0x00, "E4M3 half of the smallest subnormal ties to zero")
    check(post(-3 * 2.0 ** -10, fmt_out=mm.OUT_E4M3) == 0x82, "E4M3 subnormal tie to even")
    check(post(-2.0 ** -30, fmt_out=mm.OUT_E5M2) == 0x80, "tiny negative value gives -0")


def test_fp8_engine():
    """FP8 operands in all four layouts through descriptor and memory."""
    rng = np.random.default_rng(13)
    for trial, (fmt_a, fmt_b, fmt_out) in enumerate(((mm.FMT_E4M3, mm.FMT_E5M2, mm.OUT_FP32),
                                                     (mm.FMT_E5M2, mm.FMT_E4M3, mm.OUT_E4M3),
                                                     (mm.FMT_E5M2, mm.FMT_E5M2, mm.OUT_E5M2),
                                                     (mm.FMT_E4M3, mm.FMT_E4M3, mm.OUT_FP32))):
        trans_a, trans_b = trial & 1, trial >> 1
        m, n, k = 5, 7, 9
        memory = mm.Memory()
        a = fp8_codes(rng, (m, k), fmt_a, False)
        b = fp8_codes(rng, (k, n), fmt_b, False)
        d = {"type": mm.DESC_GEMM, "flags": mm.FLAG_END_OF_JOB, "fmt_a": fmt_a, "fmt_b": fmt_b, "fmt_out": fmt_out,
             "trans_a": trans_a, "trans_b": trans_b, "m": m, "n": n, "k": k, "kc": 4, "mb": 1, "nb": 1,
             "bias_en": 1, "scale_en": 1, "relu": 0, "clamp_en": 0,
             "a": 0x1000, "a_stride": 13, "b": 0x3003, "b_stride": 11, "c": 0x5001, "c_stride": 40,
             "bias": 0x7002, "scale": 0x8001}
        memory.write_rows(d["a"], d["a_stride"], np.ascontiguousarray(a.T if trans_a else a))
        memory.write_rows(d["b"], d["b_stride"], np.ascontiguousarray(b.T if trans_b else b))
        bias = rng.normal(0, 100, n).astype(np.float32)
        scale = rng.normal(0, 0.01, n).astype(np.float32)
        memory.write(d["bias"], bias.astype("<f4").view(np.uint8))
        memory.write(d["scale"], scale.astype("<f4").view(np.uint8))
        engine, _ = run_one(memory, [d])
        check(records(engine) == [(0, mm.ST_OK)], f"FP8 engine trial {trial} status")
        acc = scalar_fp8(a, b, fmt_a, fmt_b, 4)
        ob = mm.out_bytes(fmt_out)
        for i in range(m):
            row = memory.read(d["c"] + i * d["c_stride"], n * ob)
            for j in range(n):
                x = f32(f32(acc[i, j] + float(bias[j])) * float(scale[j]))
                if fmt_out == mm.OUT_FP32:
                    want = 0x7FC00000 if math.isnan(x) else bits(x)
                    got = int(row[4 * j:4 * j + 4].view("<u4")[0])
                else:
                    want = nearest_fp8(x, mm.FMT_E4M3 if fmt_out == mm.OUT_E4M3 else mm.FMT_E5M2)
                    got = int(row[j])
                if got != want:
                    check(False, f"FP8 engine trial {trial} at ({i},{j}): 0x{got:x} != 0x{want:x}")
                    return
        check(True, f"FP8 engine trial {trial}")


def test_sched_model():
    offsets = sched_model.header_offsets()
    base, stride = offsets["MAR_CTX_BASE"], offsets["MAR_CTX_STRIDE"]
    control, priority = offsets["MAR_CTX_CONTROL"], offsets["MAR_CTX_PRIORITY"]
    lines = ["reset 0"]
    for ctx, prio in ((0, 5), (1, 2), (2, 2)):
        lines.append(f"write 10 {base + stride * ctx + priority} {prio}")
        lines.append(f"write 11 {base + stride * ctx + control} 1")
    lines += ["doorbell 20 0 1 1", "decision 23 0", "doorbell 30 2 1 1", "decision 33 2", "doorbell 40 1 1 1",
              "decision 43 1"]
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as f:
        f.write("\n".join(lines) + "\n")
    check(sched_model.check_trace(f.name) == [], "fixed priority ties go to the lower context")
    with open(f.name, "a") as g:
        g.write("decision 60 2\n")
    check(len(sched_model.check_trace(f.name)) == 1, "a wrong decision is reported")
    os.unlink(f.name)
    top = (1 << 48) - 10
    check(sched_model.before(top, 5) and not sched_model.before(5, top), "wrap-safe compare across 2^48")


def test_sched_samples():
    """RESUME, RESUME_TILE and STATUS reads against the suspended descriptor of a trace."""
    offsets = sched_model.header_offsets()
    base, stride = offsets["MAR_CTX_BASE"], offsets["MAR_CTX_STRIDE"]

    def ctx_reg(ctx, name):
        return base + stride * ctx + offsets[name]

    lines = ["reset 0"]
    for ctx, prio in ((0, 1), (1, 6)):
        lines.append(f"write 10 {ctx_reg(ctx, 'MAR_CTX_PRIORITY')} {prio}")
        lines.append(f"write 11 {ctx_reg(ctx, 'MAR_CTX_CONTROL')} 1")
    lines += ["doorbell 20 1 1 1", "decision 23 1", "dispatch 100 1", "tile_start 200 ", "tile_end 1223",
              "tile_start 1230", "doorbell 1500 0 1 1", "decision 1503 0", "tile_end 2253", "dispatch 2260 0",
              "tile_start 2300", "tile_end 2363"]

    def run(reads):
        with tempfile.TemporaryDirectory() as directory:
            with open(os.path.join(directory, "stim.txt"), "w") as f:
                f.write("desc 1 0 type=0x1 flags=0x1 m=0x60 n=0x20 k=0x400 kc=0x0 shape=0x0\n")
                f.write("desc 0 0 type=0x1 flags=0x1 m=0x20 n=0x20 k=0x40 kc=0x0 shape=0x0\n")
                for _ in [line for line in reads if line.startswith("regread")]:
                    f.write("after dispatch 0 1 10 sample_ctx 1 RESUME\n")
            with open(os.path.join(directory, "trace.txt"), "w") as f:
                f.write("\n".join(lines + reads) + "\n")
            return sched_model.check_trace(os.path.join(directory, "trace.txt"))

    good = [f"regread 2320 2325 {ctx_reg(1, 'MAR_CTX_RESUME')} {0x80000000}",
            f"regread 2330 2335 {ctx_reg(1, 'MAR_CTX_RESUME_TILE')} 2",
            f"regread 2340 2345 {ctx_reg(1, 'MAR_CTX_STATUS')} {0x40}"]
    check(run(good) == [], f"reads of a suspended context {run(good)}")
    check(len(run([good[0].replace(str(0x80000000), "0")])) == 1, "a clear RESUME valid is reported")
    check(len(run([good[1][:-1] + "3"])) == 1, "a wrong RESUME_TILE is reported")
    check(len(run([f"regread 2280 2285 {ctx_reg(1, 'MAR_CTX_RESUME')} {0x80000000}"])) == 1,
          "a read next to a change is reported as unchecked")
    # no DEADLINE is written, so every record carries DEADLINE_MISS
    resumed = ["record 2500 0 0 0 1", "dispatch 2520 1", "tile_start 2600",
               f"regread 2700 2705 {ctx_reg(1, 'MAR_CTX_RESUME')} {0x80000000}", "tile_end 3623",
               "record 3800 1 0 0 1", f"regread 3900 3905 {ctx_reg(1, 'MAR_CTX_RESUME')} 0"]
    check(run(resumed) == [], f"RESUME stays valid while the descriptor runs again {run(resumed)}")
    stale = resumed[:-1] + [f"regread 3900 3905 {ctx_reg(1, 'MAR_CTX_RESUME')} {0x80000000}"]
    check(len(run(stale)) == 1, "RESUME still valid after the record is reported")


def test_sched_corrections():
    """Release restart, head-job deadline, the abort rule and the release window on short traces."""
    offsets = sched_model.header_offsets()
    base, stride = offsets["MAR_CTX_BASE"], offsets["MAR_CTX_STRIDE"]

    def ctx_reg(ctx, name):
        return base + stride * ctx + offsets[name]

    eoj = sched_model.Descriptor({"type": 1, "flags": 1, "m": 32, "n": 32, "k": 64})
    state = sched_model.State(offsets, {(0, i): eoj for i in range(4)}, {})
    state.write(1, ctx_reg(0, "MAR_CTX_CONTROL"), 3)
    state.write(2, ctx_reg(0, "MAR_CTX_PERIOD"), 100)
    state.doorbell(10, 0, 1)
    state.record(0, True, 60)
    check(state.release[0][0] >= 100, "the next job is released a period after the first")
    state.doorbell(150, 0, 2)
    check(state.release[0][1] <= 120, "a job rung less than a period late keeps its release")
    state.record(0, True, 200)
    state.doorbell(500, 0, 4)
    check(state.release[0][0] >= 490, f"a job rung a period late restarts its release {state.release[0]}")

    state = sched_model.State(offsets, {(1, i): eoj for i in range(2)}, {})
    state.write(1, ctx_reg(1, "MAR_CTX_CONTROL"), 1)
    state.write(2, ctx_reg(1, "MAR_CTX_DEADLINE"), 50)
    state.doorbell(10, 1, 2)
    state.record_issue(1000, 1)
    state.record(1, False, 1020)
    low, high = state.held_deadline(1)
    check(990 <= low and high <= 1080, f"a queued job's deadline starts when it becomes the head job {low} {high}")

    def run(lines, stim=""):
        with tempfile.TemporaryDirectory() as directory:
            with open(os.path.join(directory, "stim.txt"), "w") as f:
                f.write("desc 2 0 type=0x1 flags=0x1 m=0x20 n=0x20 k=0x40 kc=0x0 shape=0x0\n")
                f.write("desc 2 1 type=0x1 flags=0x1 m=0x20 n=0x20 k=0x40 kc=0x0 shape=0x0\n")
                f.write(stim)
            with open(os.path.join(directory, "trace.txt"), "w") as f:
                f.write("\n".join(lines) + "\n")
            return sched_model.check_trace(os.path.join(directory, "trace.txt"))

    setup = ["reset 0", f"write 10 {ctx_reg(2, 'MAR_CTX_CONTROL')} 1",
             f"write 11 {ctx_reg(2, 'MAR_CTX_DEADLINE')} 100000", "doorbell 20 2 2 1", "decision 23 2",
             "dispatch 100 2", "tile_start 150", "tile_end 213", "record_issue 300 2"]
    abort = f"write {{}} {ctx_reg(2, 'MAR_CTX_ABORT')} 1"
    # an END_OF_JOB record is open and the next job's GEMM is not dispatched: the abort is ignored
    ignored = setup + [abort.format(320), "record 400 2 0 0 0", "dispatch 420 2", "tile_start 450",
                       "tile_end 513", "record_issue 600 2", "record 700 2 1 0 0"]
    check(run(ignored) == [], f"an abort during an END_OF_JOB record is ignored {run(ignored)}")
    wrong = [line.replace("record 700 2 1 0 0", "record 700 2 1 4 0") for line in ignored]
    check(any("no ABORT write hits" in p for p in run(wrong)), "an SW_ABORT that the rule does not name is reported")
    # the next job's GEMM has been dispatched, so it takes the abort
    hit = setup + ["dispatch 310 2", abort.format(320), "record 400 2 0 0 0", "record_issue 500 2",
                   "record 600 2 1 4 0"]
    check(run(hit, "sched abort_in_record 2 0\n") == [], f"a dispatched GEMM takes the abort {run(hit)}")
    missed = [line.replace("record 600 2 1 4 0", "record 600 2 1 0 0") for line in hit]
    check(any("under the abort rule" in p for p in run(missed)), "an abort that hits nothing is reported")
    late = [line.replace(abort.format(320), abort.format(450)) for line in hit]
    check(any("does not fall within" in p for p in run(late, "sched abort_in_record 2 0\n")),
          "an abort outside the record write is reported")

    # ABORTs in or just after the dispatch of three GEMMs in turn: each write hits the GEMM just
    # dispatched, so the descriptors behind it are still dispatched and not taken as aborted waiting
    more = "".join(f"desc 2 {index} type=0x1 flags=0x1 m=0x20 n=0x20 k=0x40 kc=0x0 shape=0x0\n"
                   for index in (2, 3))
    turns = ["reset 0", f"write 10 {ctx_reg(2, 'MAR_CTX_CONTROL')} 1",
             f"write 11 {ctx_reg(2, 'MAR_CTX_DEADLINE')} 100000", "doorbell 20 2 4 1", "decision 23 2"]
    for index, cycle in enumerate((100, 200, 300)):
        turns += [f"dispatch {cycle} 2", abort.format(cycle + index), f"record_issue {cycle + 40} 2",
                  f"record {cycle + 60} 2 {index} 4 0", f"decision {cycle + 62} 2"]
    turns += ["dispatch 400 2", "tile_start 450", "tile_end 513", "record_issue 600 2", "record 700 2 3 0 0"]
    check(run(turns, more) == [], f"aborts at their dispatches hit each dispatched GEMM {run(turns, more)}")

    # a budget overrun retires a GEMM after its first tile, its record is issued and the next
    # descriptor of its context is dispatched before the record's response, so the context stays
    # dispatched and a decision for a worse context while it finishes is not wrong
    overrun = ("desc 2 0 type=0x1 flags=0x1 m=0x40 n=0x20 k=0x40 kc=0x0 shape=0x0\n"
               "desc 2 1 type=0x1 flags=0x1 m=0x20 n=0x20 k=0x40 kc=0x0 shape=0x0\n"
               "desc 3 0 type=0x1 flags=0x1 m=0x20 n=0x20 k=0x40 kc=0x0 shape=0x0\n")
    retired = ["reset 0", f"write 10 {ctx_reg(2, 'MAR_CTX_CONTROL')} 5", f"write 11 {ctx_reg(2, 'MAR_CTX_PRIORITY')} 1",
               f"write 12 {ctx_reg(3, 'MAR_CTX_CONTROL')} 1", f"write 13 {ctx_reg(3, 'MAR_CTX_PRIORITY')} 5",
               f"write 14 {ctx_reg(2, 'MAR_CTX_DEADLINE')} 100000", f"write 15 {ctx_reg(3, 'MAR_CTX_DEADLINE')} 100000",
               "doorbell 20 2 2 1", "doorbell 22 3 1 1", "decision 25 2", "dispatch 100 2", "decision 103 3",
               "tile_start 150", "tile_end 213", "record_issue 300 2", "dispatch 303 2", "decision 306 3",
               "record 400 2 0 3 0", "tile_start 450", "tile_end 513", "decision 560 3", "dispatch 561 3",
               "record_issue 600 2", "decision 602 3", "record 700 2 1 0 0", "tile_start 750", "tile_end 813",
               "record_issue 900 3", "decision 902 none", "record 1000 3 0 0 0"]
    check(run(retired, overrun) == [], f"a dispatch after an issued overrun record takes the next descriptor "
                                       f"{run(retired, overrun)}")
    early = [line for line in retired if line not in ("dispatch 303 2", "decision 306 3", "tile_start 450",
                                                       "tile_end 513", "record_issue 600 2", "decision 602 3",
                                                       "record 700 2 1 0 0")]
    check(any("decision 3" in p for p in run(early, overrun)),
          f"a decision for a worse context while the better one waits undispatched is reported {run(early, overrun)}")

    # a periodic context named by a decision after its END_OF_JOB record and before its next release
    window = ["reset 0", f"write 10 {ctx_reg(2, 'MAR_CTX_CONTROL')} 3", f"write 11 {ctx_reg(2, 'MAR_CTX_PERIOD')} 5000",
              f"write 12 {ctx_reg(2, 'MAR_CTX_DEADLINE')} 5000", "doorbell 20 2 2 1", "decision 23 2", "dispatch 100 2", "tile_start 150", "tile_end 213",
              "record_issue 300 2", "decision 302 none", "record 400 2 0 0 0"]
    check(run(window) == [], f"no decision names the context in the window {run(window)}")
    named = [line.replace("decision 302 none", "decision 302 2") for line in window]
    check(any("not released" in p for p in run(named)), "a decision in the release window is reported")


def test_clamp_order():
    neg_zero = np.float32(-0.0)
    got = mm.clamp_ordered(np.array([neg_zero, np.float32(-1), np.float32(np.nan), np.float32(3)]),
                           np.float32(0.0), np.float32(2.0))
    bits = got.view(np.uint32)
    check(bits[0] == 0x00000000, "clamp raises -0 to a +0 minimum")
    check(bits[1] == 0x00000000, "clamp raises -1 to the minimum")
    check(np.isnan(got[2]), "a NaN value passes the clamp")
    check(got[3] == np.float32(2), "clamp lowers to the maximum")
    got = mm.clamp_ordered(np.array([np.float32(5), neg_zero]), np.float32(np.nan), neg_zero)
    bits = got.view(np.uint32)
    check(bits[0] == 0x80000000 and bits[1] == 0x80000000, "a NaN minimum is not applied")


def test_start_check():
    """The testbench's start check on a made-up trace of three jobs."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))
    import run_cases

    a_lines = 0x8000_0000 // sched_model.LINE
    c_lines = 0x8004_0000 // sched_model.LINE
    stim = ["ctx 1 base=0x40000000 log2=4", "ctx 2 base=0x40010000 log2=4", "ctx 3 base=0x40020000 log2=4",
            "sched standby 3",
            "desc 1 0 type=1 m=32 n=64 k=64 a=0x80000000 a_stride=64 b=0x80010000 b_stride=64 shape=0",
            "desc 2 0 type=1 m=32 n=32 k=64 a=0x80020000 a_stride=64 b=0x80030000 b_stride=32 shape=0",
            "desc 3 0 type=1 m=32 n=32 k=64 a=0x80040000 a_stride=64 b=0x80050000 b_stride=32 shape=0"]

    def run(late, decision, dispatch):
        # ctx 2 is dispatched at the last tile start of ctx 1, whose tile ends at 263, and its
        # operands arrive at 240; ctx 3 preempts it after its first tile
        events = [("dispatch", 100, ["1"]), ("rbeat", 150, [str(a_lines)]), ("tile_start", 130, []),
                  ("tile_end", 193, []), ("dispatch", 200, ["2"]), ("tile_start", 200, []),
                  ("tile_end", 263, []), ("rbeat", 240, [str(0x8002_0000 // sched_model.LINE)]),
                  ("tile_start", 300 + late, []), ("rbeat", 310 + late, [str(c_lines)]),
                  ("decision", decision + late, ["3"]), ("dispatch", dispatch + late, ["3"]),
                  ("tile_end", 363 + late, []), ("tile_start", 400 + late, []), ("tile_end", 463 + late, [])]
        events.sort(key=lambda e: e[1])
        with tempfile.TemporaryDirectory() as out:
            path = os.path.join(out, "stim.txt")
            with open(path, "w") as f:
                f.write("\n".join(stim) + "\n")
            return run_cases.check_starts(run_cases.job_starts(events, path), "t")

    lines, problems = run(0, 320, 330)
    check(len(lines) == 2 and not problems, f"two starts within the bound {lines} {problems}")
    check("ctx=2 descriptor=0 first_tile=300 tile_end=263 kind=ctx strict=0 from_tile_end=37 "
          "from_last_condition=37" in lines[0], f"the tile started in the dispatch cycle is the old job's {lines}")
    check("strict=1 from_tile_end=37" in lines[1], f"a standby decided before the tile end is strict {lines}")
    lines, problems = run(40, 320, 330)
    check(len(problems) == 1 and "ctx 2" in problems[0], f"a start 77 cycles after the tile end fails {problems}")
    lines, problems = run(0, 380, 385)
    check(not problems and len(lines) == 2 and "strict=0 from_tile_end=20 from_last_condition=20" in lines[1],
          f"a standby decided after the tile end is measured from its conditions {lines}")

    # operands read before the dispatch and again after it count from the first read with first_read
    again = [("dispatch", 100, ["1"]), ("tile_start", 130, []), ("tile_end", 193, []),
             ("rbeat", 150, [str(0x8002_0000 // sched_model.LINE)]), ("dispatch", 240, ["2"]),
             ("rbeat", 330, [str(0x8002_0000 // sched_model.LINE)]), ("tile_start", 350, []), ("tile_end", 413, [])]
    with tempfile.TemporaryDirectory() as out:
        path = os.path.join(out, "stim.txt")
        with open(path, "w") as f:
            f.write("\n".join(stim) + "\n")
        lines, problems = run_cases.check_starts(run_cases.job_starts(again, path), "t")
        check(not problems and "from_last_condition=20" in lines[0], f"a repeated read moves the condition {lines}")
        lines, problems = run_cases.check_starts(run_cases.job_starts(again, path, True), "t")
        check(len(problems) == 1 and "from_last_condition=110" in lines[0],
              f"with first_read the first read is the condition {lines} {problems}")

    # a second GEMM of one context is held to the bound from its own conditions only
    one = {"ctx": 1, "descriptor": 1, "first_tile": 900, "tile_end": 300, "kind": "one_ctx", "strict": False,
           "from_tile_end": 600, "from_last_condition": 40}
    lines, problems = run_cases.check_starts([one], "t")
    check(not problems and "kind=one_ctx" in lines[0], f"one context within its conditions passes {problems}")
    lines, problems = run_cases.check_starts([dict(one, from_last_condition=65)], "t")
    check(len(problems) == 1 and "in one context" in problems[0], f"one context past its conditions fails {problems}")


def test_standby_kept():
    """A standby preemptor whose first-tile lines are read twice before its first tile is reported."""
    offsets = sched_model.header_offsets()
    base, stride = offsets["MAR_CTX_BASE"], offsets["MAR_CTX_STRIDE"]

    def ctx_reg(ctx, name):
        return base + stride * ctx + offsets[name]

    stim = ("ctx 2 base=0x40000000 log2=4\nctx 5 base=0x40010000 log2=4\n"
            "sched standby 5\nsched standby_kept 5\n"
            "desc 2 0 type=1 flags=1 m=64 n=32 k=64 a=0x80000000 a_stride=64 b=0x80010000 b_stride=32 shape=0\n"
            "desc 5 0 type=1 flags=1 m=32 n=32 k=64 a=0x80040000 a_stride=64 b=0x80050000 b_stride=32 shape=0\n")
    lines = sorted(sched_model.Descriptor({"type": 1, "m": 32, "n": 32, "k": 64, "a": 0x8004_0000, "a_stride": 64,
                                           "b": 0x8005_0000, "b_stride": 32}).first_tile_lines())
    setup = ["reset 0"]
    for ctx, priority in ((2, 6), (5, 0)):
        setup += [f"write {10 + ctx} {ctx_reg(ctx, 'MAR_CTX_CONTROL')} 1",
                  f"write {11 + ctx} {ctx_reg(ctx, 'MAR_CTX_PRIORITY')} {priority}",
                  f"write {12 + ctx} {ctx_reg(ctx, 'MAR_CTX_DEADLINE')} 100000"]
    trace = setup + ["doorbell 20 2 1 1", "decision 23 2", "dispatch 100 2", "tile_start 150", "doorbell 160 5 1 1",
                     "decision 163 5"] + [f"rbeat {170 + i // 4} {line}" for i, line in enumerate(lines)] + \
        ["tile_end 213", "dispatch 215 5", "tile_start 230", "tile_end 293", "record_issue 400 5",
         "record 420 5 0 0 0", "decision 422 2", "dispatch 430 2", "tile_start 450", "tile_end 513",
         "record_issue 600 2", "decision 602 none", "record 620 2 0 0 0"]

    def run(events):
        with tempfile.TemporaryDirectory() as directory:
            with open(os.path.join(directory, "stim.txt"), "w") as f:
                f.write(stim)
            with open(os.path.join(directory, "trace.txt"), "w") as f:
                f.write("\n".join(sorted(events, key=lambda e: int(e.split()[1]))) + "\n")
            return sched_model.check_trace(os.path.join(directory, "trace.txt"))

    check(run(trace) == [], f"a standby read once is kept {run(trace)}")
    twice = trace + [f"rbeat {200 + i // 8} {line}" for i, line in enumerate(lines)]
    check(any("was not kept" in p for p in run(twice)), f"a standby read twice is reported {run(twice)}")


def test_held_job_end():
    """A successor that starts after a GEMM which started no tile, measured from that GEMM's end."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))
    import run_cases

    offsets = sched_model.header_offsets()
    base, stride = offsets["MAR_CTX_BASE"], offsets["MAR_CTX_STRIDE"]

    def ctx_reg(ctx, name):
        return base + stride * ctx + offsets[name]

    stim = ("ctx 2 base=0x40000000 log2=4\nctx 5 base=0x40010000 log2=4\n"
            "desc 2 0 type=1 flags=0 m=32 n=32 k=64 a=0x80000000 a_stride=64 b=0x80010000 b_stride=32 shape=0\n"
            "desc 2 1 type=1 flags=1 m=32 n=32 k=64 a=0x80020000 a_stride=64 b=0x80030000 b_stride=32 shape=0\n"
            "desc 5 0 type=1 flags=1 m=32 n=32 k=64 a=0x80040000 a_stride=64 b=0x80050000 b_stride=32 shape=0\n")
    lines = sorted(sched_model.Descriptor({"type": 1, "m": 32, "n": 32, "k": 64, "a": 0x8004_0000, "a_stride": 64,
                                           "b": 0x8005_0000, "b_stride": 32}).first_tile_lines())
    setup = ["reset 0"]
    for ctx, priority in ((2, 2), (5, 6)):
        setup += [f"write {10 + ctx} {ctx_reg(ctx, 'MAR_CTX_CONTROL')} 1",
                  f"write {11 + ctx} {ctx_reg(ctx, 'MAR_CTX_PRIORITY')} {priority}",
                  f"write {12 + ctx} {ctx_reg(ctx, 'MAR_CTX_DEADLINE')} 100000"]
    # context 5 is loaded as the successor of context 2, whose second GEMM is dispatched after the
    # store responses of its first and has started no tile when a PRIORITY write makes context 5
    # the better one
    head = setup + ["doorbell 20 2 2 1", "decision 23 2", "dispatch 100 2", "tile_start 150", "doorbell 160 5 1 1",
                    "decision 163 5"] + [f"rbeat {170 + i // 4} {line}" for i, line in enumerate(lines)] + \
        ["tile_end 213", "record_issue 400 2", "dispatch 405 2", "decision 408 5", "record 420 2 0 0 0"]
    tail = ["tile_end 593", "record_issue 700 5", "record 720 5 0 0 0", "decision 722 2", "dispatch 730 2",
            "tile_start 750", "tile_end 813", "record_issue 900 2", "decision 902 none", "record 920 2 1 0 0"]
    preempted = head + [f"write 500 {ctx_reg(5, 'MAR_CTX_PRIORITY')} 0", "decision 504 5", "dispatch 510 5",
                        "tile_start 530"] + tail

    def run(events, cfg=""):
        with tempfile.TemporaryDirectory() as directory:
            with open(os.path.join(directory, "stim.txt"), "w") as f:
                f.write(stim)
            with open(os.path.join(directory, "tb.cfg"), "w") as f:
                f.write(cfg)
            trace = os.path.join(directory, "trace.txt")
            with open(trace, "w") as f:
                f.write("\n".join(sorted(events, key=lambda e: int(e.split()[1]))) + "\n")
            problems = sched_model.check_trace(trace)
            preempts = run_cases.preempt_decisions(os.path.join(directory, "sched.txt"))
            parsed = run_cases.read_trace(trace)
            starts = run_cases.job_starts(parsed, os.path.join(directory, "stim.txt"), False,
                                          os.path.join(directory, "tb.cfg"), preempts)
            return problems, run_cases.check_starts(starts, "t")

    problems, (found, start_problems) = run(preempted)
    check(problems == [] and start_problems == [] and "ctx=5 descriptor=0 first_tile=530" in found[0] and
          "from_last_condition=26" in found[0],
          f"a successor that becomes the preemptor counts from that decision {problems} {found} {start_problems}")
    late = [e.replace("tile_start 530", "tile_start 580") for e in preempted]
    problems, (found, start_problems) = run(late)
    check(len(problems) == 1 and "76 cycles" in problems[0] and len(start_problems) == 1,
          f"a preemptor 76 cycles after that decision fails {problems} {start_problems}")

    # the second GEMM fails on its A strip, and context 5 follows it as the next job
    error_line = 0x8002_0000 // sched_model.LINE
    failed = head + [f"ar 440 {0x8002_0000} 1", f"rbeat 470 {error_line}", f"rbeat 490 {error_line + 1}",
                     "dispatch 500 5", "tile_start 530", "tile_end 593", "record_issue 600 2",
                     "record 620 2 1 2 0", "record_issue 700 5", "decision 702 none", "record 720 5 0 0 0"]
    cfg = f"error {0x8002_0000} {0x8002_0040} 1 0 2\n"
    _, (found, start_problems) = run(failed, cfg)
    check(start_problems == [] and "from_last_condition=60" in found[0],
          f"a successor of a failed GEMM counts from its error response {found} {start_problems}")
    _, (found, start_problems) = run([e.replace("tile_start 530", "tile_start 540") for e in failed], cfg)
    check(len(start_problems) == 1 and "70 cycles" in start_problems[0],
          f"a successor 70 cycles after the error response fails {start_problems}")


def test_doorbell_order():
    """A doorbell's line is written at its B handshake, after the decision that it gives, and the
    key of the rung context starts at its W handshake, so a decision for a context whose later
    deadline does not beat the running one does not stop the running GEMM."""
    offsets = sched_model.header_offsets()
    base, stride = offsets["MAR_CTX_BASE"], offsets["MAR_CTX_STRIDE"]

    def ctx_reg(ctx, name):
        return base + stride * ctx + offsets[name]

    stim = ("desc 2 0 type=0x1 flags=0x1 m=0x40 n=0x20 k=0x40 kc=0x0 shape=0x0\n"
            "desc 5 0 type=0x1 flags=0x1 m=0x20 n=0x20 k=0x40 kc=0x0 shape=0x0\n")

    def run(deadline_5):
        lines = ["reset 0", f"write 5 {offsets['MAR_REG_DISCIPLINE']} 2"]
        for ctx, deadline in ((2, 100000), (5, deadline_5)):
            lines += [f"write {10 + ctx} {ctx_reg(ctx, 'MAR_CTX_CONTROL')} 1",
                      f"write {11 + ctx} {ctx_reg(ctx, 'MAR_CTX_DEADLINE')} {deadline}"]
        lines += ["doorbell 20 2 1 1", "decision 23 2", "dispatch 100 2", "tile_start 150", "decision 163 5",
                  "doorbell 160 5 1 1", "tile_end 213", "tile_start 214", "tile_end 277", "record_issue 300 2",
                  "decision 302 5", "record 320 2 0 0 0", "dispatch 330 5", "tile_start 350", "tile_end 413",
                  "record_issue 500 5", "decision 502 none", "record 520 5 0 0 0"]
        with tempfile.TemporaryDirectory() as directory:
            with open(os.path.join(directory, "stim.txt"), "w") as f:
                f.write(stim)
            with open(os.path.join(directory, "trace.txt"), "w") as f:
                f.write("\n".join(lines) + "\n")
            return sched_model.check_trace(os.path.join(directory, "trace.txt"))

    later = run(100000)
    check(later == [], f"a decision before its doorbell's line for a later deadline stops nothing {later}")
    earlier = run(50)
    check(any("started after the decision for ctx 5" in p for p in earlier),
          f"a tile after the decision for an earlier deadline is reported {earlier}")


STOP_GEMM = "type=1 flags=1 k=64 a_stride=64 b_stride=32 shape=0"


def context_setup(contexts):
    """Reset and the CONTROL, PRIORITY and DEADLINE writes of each (context, control, priority)."""
    lines = ["reset 0"]
    for ctx, control, priority in contexts:
        lines += [f"write {10 + ctx} {context_register(ctx, 'MAR_CTX_CONTROL')} {control}",
                  f"write {11 + ctx} {context_register(ctx, 'MAR_CTX_PRIORITY')} {priority}",
                  f"write {12 + ctx} {context_register(ctx, 'MAR_CTX_DEADLINE')} 100000"]
    return lines


def context_register(ctx, name):
    offsets = sched_model.header_offsets()
    return offsets["MAR_CTX_BASE"] + offsets["MAR_CTX_STRIDE"] * ctx + offsets[name]


def run_both_checks(stim, events):
    """Problems of the discipline model and the start measures and problems of a short trace."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))
    import run_cases

    with tempfile.TemporaryDirectory() as directory:
        with open(os.path.join(directory, "stim.txt"), "w") as f:
            f.write(stim)
        trace = os.path.join(directory, "trace.txt")
        with open(trace, "w") as f:
            f.write("\n".join(sorted(events, key=lambda e: int(e.split()[1]))) + "\n")
        problems = sched_model.check_trace(trace)
        preempts = run_cases.preempt_decisions(os.path.join(directory, "sched.txt"))
        starts = run_cases.job_starts(run_cases.read_trace(trace), os.path.join(directory, "stim.txt"), False,
                                      None, preempts)
        return problems, run_cases.check_starts(starts, "t")


def test_stop_conditions():
    """A successor of a GEMM stopped by an overrun or by an ABORT write before its first tile."""
    # context 1 overruns its budget of 200 at cycle 250 with tiles left, and context 2, named
    # before that, is dispatched at 260
    stim = ("ctx 1 base=0x40000000 log2=4 budget=200 control=5\nctx 2 base=0x40010000 log2=4 budget=0 control=1\n"
            f"desc 1 0 {STOP_GEMM} m=32 n=128 a=0x80000000 b=0x80010000\n"
            f"desc 2 0 {STOP_GEMM} m=32 n=32 a=0x80020000 b=0x80030000\n")
    overrun = context_setup(((1, 5, 2), (2, 1, 6))) + [
        "doorbell 20 1 1 1", "decision 23 1", "dispatch 30 1", "tile_start 50", "tile_end 80", "doorbell 100 2 1 1",
        "decision 103 2", "tile_start 110", "tile_end 140", "record_issue 200 1", "record 220 1 0 3 0",
        "dispatch 260 2", "tile_start 290", "tile_end 353", "record_issue 400 2", "decision 402 none",
        "record 420 2 0 0 0"]
    problems, (found, start_problems) = run_both_checks(stim, overrun)
    check(problems == [] and start_problems == [] and "ctx=2 descriptor=0 first_tile=290" in found[0] and
          "from_tile_end=40" in found[0],
          f"a successor of an overrun counts from the overrun {problems} {found} {start_problems}")
    late = [e for e in overrun if e != "tile_start 290"] + ["tile_start 330"]
    problems, (found, start_problems) = run_both_checks(stim, late)
    check(len(start_problems) == 1 and "80 cycles" in start_problems[0],
          f"a successor 80 cycles after the overrun fails {found} {start_problems}")

    # context 1's second GEMM is dispatched after context 2 was named, starts no tile, and is
    # aborted at 300, and context 2 is dispatched once its record is issued
    stim = ("ctx 1 base=0x40000000 log2=4\nctx 2 base=0x40010000 log2=4\n"
            f"desc 1 0 {STOP_GEMM} m=32 n=32 a=0x80000000 b=0x80010000\n"
            f"desc 1 1 {STOP_GEMM} m=32 n=64 a=0x80040000 b=0x80050000\n"
            f"desc 2 0 {STOP_GEMM} m=32 n=32 a=0x80020000 b=0x80030000\n")
    early = context_setup(((1, 1, 2), (2, 1, 6))) + [
        "doorbell 20 1 2 1", "decision 23 1", "dispatch 30 1", "tile_start 50", "tile_end 113",
        "doorbell 150 2 1 1", "decision 153 2", "record_issue 200 1", "record 220 1 0 0 0", "dispatch 225 1",
        f"write 300 {context_register(1, 'MAR_CTX_ABORT')} 1", "decision 310 1", "record_issue 330 1",
        "dispatch 335 2", "record 340 1 1 4 0", "tile_start 350", "tile_end 413", "record_issue 500 2",
        "decision 502 none", "record 520 2 0 0 0"]
    _, (found, start_problems) = run_both_checks(stim, early)
    check(start_problems == [] and "from_tile_end=50" in found[0],
          f"a successor of a GEMM aborted before its first tile counts from the write {found} {start_problems}")
    late = [e for e in early if e != "tile_start 350"] + ["tile_start 380"]
    _, (found, start_problems) = run_both_checks(stim, late)
    check(len(start_problems) == 1 and "80 cycles" in start_problems[0],
          f"a successor 80 cycles after the ABORT write fails {start_problems}")


def test_stopped_dispatch():
    """A dispatch after an ABORT write or an overrun stopped the running GEMM for good."""
    # context 1's second GEMM is dispatched after context 2 was named and loaded, starts no tile,
    # and is aborted at 300 while its loads still run, and context 1 stays the best ready context
    # until the record, so context 2 is no preemptor and is named again at 702
    stim = ("ctx 1 base=0x40000000 log2=4\nctx 2 base=0x40010000 log2=4\n"
            f"desc 1 0 {STOP_GEMM} m=32 n=32 a=0x80000000 b=0x80010000\n"
            f"desc 1 1 {STOP_GEMM} m=32 n=64 a=0x80040000 b=0x80050000\n"
            f"desc 2 0 {STOP_GEMM} m=32 n=32 a=0x80020000 b=0x80030000\n")
    lines = sorted(sched_model.Descriptor({"type": 1, "m": 32, "n": 32, "k": 64, "a": 0x8002_0000, "a_stride": 64,
                                           "b": 0x8003_0000, "b_stride": 32}).first_tile_lines())
    aborted = context_setup(((1, 1, 2), (2, 1, 6))) + [
        "doorbell 20 1 2 1", "decision 23 1", "dispatch 30 1", "tile_start 50", "tile_end 113",
        "doorbell 150 2 1 1", "decision 153 2", "record_issue 200 1", "record 220 1 0 0 0", "dispatch 225 1",
        f"write 300 {context_register(1, 'MAR_CTX_ABORT')} 1", "decision 310 1", "record_issue 707 1",
        "record 720 1 1 4 0", "decision 702 2", "dispatch 705 2", "tile_start 730", "tile_end 793",
        "record_issue 900 2", "decision 902 none", "record 920 2 0 0 0"]
    aborted += [f"rbeat {160 + i // 4} {line}" for i, line in enumerate(lines)]
    problems, (found, start_problems) = run_both_checks(stim, aborted)
    check(problems == [] and start_problems == [] and "from_tile_end=28" in found[0],
          f"a dispatch after an aborted GEMM is no preemption {problems} {found} {start_problems}")
    late = [e for e in aborted if e != "tile_start 730"] + ["tile_start 780"]
    problems, (found, start_problems) = run_both_checks(stim, late)
    check(problems == [] and len(start_problems) == 1 and "78 cycles" in start_problems[0],
          f"a start 78 cycles after that decision fails {problems} {start_problems}")
    # context 1's first GEMM overruns at 150 after one tile, and its record AW follows the dispatch
    # of its second GEMM at 160
    stim = ("ctx 1 base=0x40000000 log2=4 budget=100 control=5\nsched expect_tiles 1 1 1\n"
            f"desc 1 0 {STOP_GEMM} m=32 n=96 a=0x80000000 b=0x80010000\n"
            f"desc 1 1 {STOP_GEMM} m=32 n=32 a=0x80040000 b=0x80050000\n")
    behind = context_setup(((1, 5, 2),)) + [
        "doorbell 20 1 2 1", "decision 23 1", "dispatch 30 1", "tile_start 50", "tile_end 113", "dispatch 160 1",
        "tile_start 180", "record_issue 200 1", "record 220 1 0 3 0", "tile_end 243", "record_issue 300 1",
        "decision 302 none", "record 320 1 1 0 0"]
    problems, _ = run_both_checks(stim, behind)
    check(problems == [], f"a dispatch after an overrun takes the next GEMM {problems}")
    problems, _ = run_both_checks(stim, behind + ["tile_start 250", "tile_end 280"])
    check(any("started tile 2 of 1" in p for p in problems), f"a second tile of that GEMM is reported {problems}")


def test_blocked_release():
    """A release of a context whose head SEM_WAIT is blocked owes a decision only once signalled."""
    # context 3's second job waits on semaphore 0, which context 4 signals between the record of
    # its NOP at 405 and its own record issue at 410
    stim = ("ctx 3 base=0x40000000 log2=4\nctx 4 base=0x40010000 log2=4\n"
            f"desc 3 0 {STOP_GEMM} m=32 n=32 a=0x80000000 b=0x80010000\n"
            "desc 3 1 type=3 flags=0 sem=0 target=1\n"
            f"desc 3 2 {STOP_GEMM} m=32 n=32 a=0x80020000 b=0x80030000\n"
            "desc 4 0 type=0 flags=0\ndesc 4 1 type=2 flags=1 sem=0 target=0\n")
    blocked = context_setup(((3, 3, 1), (4, 1, 5))) + [
        f"write 16 {context_register(3, 'MAR_CTX_PERIOD')} 200", "doorbell 20 3 3 1", "decision 23 3", "dispatch 30 3",
        "tile_start 50", "tile_end 113", "record_issue 150 3", "record 170 3 0 0 0", "decision 172 none",
        "doorbell 300 4 2 1", "decision 303 4", "record_issue 395 4", "record 405 4 0 0 0", "record_issue 410 4",
        "decision 412 3", "record_issue 415 3", "dispatch 420 3", "record 430 4 1 0 0", "record 435 3 1 0 0",
        "tile_start 440", "tile_end 503", "record_issue 600 3", "decision 602 none", "record 620 3 2 0 0"]
    problems, _ = run_both_checks(stim, blocked)
    check(problems == [], f"a release behind a blocked SEM_WAIT owes no decision {problems}")
    problems, _ = run_both_checks(stim, [e for e in blocked if e != "decision 412 3"] + ["decision 425 3"])
    check(len(problems) == 1 and "release of ctx 3" in problems[0],
          f"no decision within 4 cycles of the signal is reported {problems}")


def short_trace(stim, events, memory="write_latency 4\nbackpressure 0\n"):
    """Problems and summary of the discipline model on a short trace with its stimulus and tb.cfg,
    or without a tb.cfg when memory is None."""
    with tempfile.TemporaryDirectory() as directory:
        with open(os.path.join(directory, "stim.txt"), "w") as f:
            f.write(stim)
        if memory is not None:
            with open(os.path.join(directory, "tb.cfg"), "w") as f:
                f.write(memory)
        trace = os.path.join(directory, "trace.txt")
        with open(trace, "w") as f:
            f.write("\n".join(sorted(events, key=lambda e: int(e.split()[1]))) + "\n")
        problems = sched_model.check_trace(trace)
        with open(os.path.join(directory, "sched.txt")) as f:
            return problems, f.read()


# context 1 (nine tiles) is stopped at 183 by context 2 in its third tile, which ends at 241, context
# 2 is dispatched at 250 and starts its first tile at 1,400
STOPPED = ["doorbell 20 1 1 1", "decision 23 1", "dispatch 30 1", "tile_start 50", "tile_end 113", "tile_start 114",
           "tile_end 177", "tile_start 178", "doorbell 180 2 1 1", "decision 183 2", "tile_end 241", "dispatch 250 2",
           "tile_start 1400", "tile_end 1463", "record_issue 1500 2", "decision 1502 none", "record 1520 2 0 0 0"]
# the last read of context 2's first-tile operands holds its first tile back
STOPPED += [f"rbeat 1370 {line}" for line in sorted(sched_model.Descriptor(
    {"type": 1, "m": 32, "n": 32, "k": 64, "a": 0x8002_0000, "a_stride": 64, "b": 0x8003_0000,
     "b_stride": 32}).first_tile_lines())]


def test_decision_span():
    """A span of decisions that must all name one context: a context behind a running job whose head
    is a reached SEM_WAIT stays ready and the best until it is dispatched."""
    stim = ("sched decisions_name 1 decision 1 1 dispatch 1 1\n"
            f"desc 0 0 {STOP_GEMM} m=32 n=32 a=0x80000000 b=0x80010000\n"
            "desc 1 0 type=3 flags=0 sem=0 target=3\n"
            f"desc 1 1 {STOP_GEMM} m=32 n=32 a=0x80020000 b=0x80030000\n"
            f"desc 2 0 {STOP_GEMM} m=32 n=32 a=0x80040000 b=0x80050000\n")
    sem = sched_model.SEM_REGS
    good = context_setup(((0, 1, 5), (1, 1, 7), (2, 1, 9))) + [
        f"write 15 {sem} 5", "doorbell 20 0 1 1", "decision 23 0", "dispatch 40 0", "tile_start 60",
        "doorbell 100 2 1 1", "decision 103 2", "doorbell 105 1 2 1", "decision 108 1", "tile_end 123",
        "record_issue 140 1", "record 160 1 0 0 0", "dispatch 170 1", "decision 172 2", "record_issue 200 0",
        "record 220 0 0 0 0", "tile_start 230", "tile_end 293", "record_issue 400 1", "dispatch 402 2",
        "decision 404 none", "record 420 1 1 0 0", "tile_start 430", "tile_end 493", "record_issue 600 2",
        "record 620 2 0 0 0"]

    def run(events, text=stim):
        return short_trace(text, events, None)[0]

    check(run(good) == [], f"every decision of the span names the context {run(good)}")
    # the wrong decision is one that the window of the decision check accepts, because the
    # context's head is a SEM_WAIT
    dropped = good + ["decision 130 2", "decision 135 1"]
    problems = run(dropped)
    check(len(problems) == 1 and problems[0].startswith("cycle 130: decision 2 between decision 1 1 at cycle 108"),
          f"a decision naming another context in the span is reported {problems}")
    empty = stim.replace("decision 1 1 dispatch 1 1", "record 1 1 dispatch 1 1")
    problems = run(good, empty)
    check(len(problems) == 1 and problems[0].startswith("cycle 160: no decision between"),
          f"a span without a decision is reported {problems}")
    missing = stim.replace("dispatch 1 1", "dispatch 1 2")
    problems = run(good, missing)
    check(len(problems) == 1 and "no dispatch 1 2 in the trace" in problems[0],
          f"a span whose end is not in the trace is reported {problems}")
    malformed = stim.replace("dispatch 1 1", "tile_start 1 1")
    problems = run(good, malformed)
    check(len(problems) == 1 and problems[0].startswith("cannot read"), f"a malformed span is reported {problems}")


def test_overrun_window():
    """An overrun placed by a case between a GEMM's stop and the next job's first tile."""
    # context 1 (nine tiles with a budget) is stopped at 183 by context 2 in its third tile, which
    # ends at 241, and context 2's first tile starts at 1,400
    stim = ("ctx 1 base=0x40000000 log2=4 budget={budget} control=5\nctx 2 base=0x40010000 log2=4 control=1\n"
            f"desc 1 0 {STOP_GEMM} m=96 n=96 a=0x80000000 b=0x80010000\n"
            f"desc 2 0 {STOP_GEMM} m=32 n=32 a=0x80020000 b=0x80030000\n"
            "sched overrun_window 1 0 {phase}\n")
    events = context_setup(((1, 5, 6), (2, 1, 2))) + [
        "doorbell 20 1 1 1", "decision 23 1", "dispatch 30 1", "tile_start 50", "tile_end 113", "tile_start 114",
        "tile_end 177", "tile_start 178", "doorbell 180 2 1 1", "decision 183 2", "tile_end 241", "dispatch 250 2",
        "record_issue 1300 1", "record 1310 1 0 3 0", "tile_start 1400", "tile_end 1463", "record_issue 1500 2",
        "decision 1502 none", "record 1520 2 0 0 0"]
    line = min(sched_model.operand_lines(sched_model.Descriptor(
        {"type": 1, "m": 96, "n": 96, "k": 64, "a": 0x8000_0000, "a_stride": 64, "b": 0x8001_0000,
         "b_stride": 32})))

    def run(phase, budget, memory="write_latency 1000\nbackpressure 0\n", extra=()):
        return short_trace(stim.format(budget=budget, phase=phase), events + list(extra), memory)[0]

    def outside(problems, phase):
        return len(problems) == 1 and f"outside its {phase} window" in problems[0]

    check(run("draining", 700) == [], f"an overrun while the third block is stored passes {run('draining', 700)}")
    check(outside(run("draining", 200), "draining"), "an overrun 9 cycles after the tile end is reported")
    check(outside(run("draining", 100), "draining"), "an overrun inside the third tile is reported")
    check(outside(run("draining", 700, "write_latency 100\nbackpressure 0\n"), "draining"),
          "an overrun after the store can have its response is reported")
    check(outside(run("draining", 1340), "draining"), "an overrun 10 cycles before the next job is reported")
    fast = "write_latency 4\nbackpressure 0\n"
    check(run("suspended", 1100, fast) == [], f"an overrun once the GEMM is done passes {run('suspended', 1100, fast)}")
    check(outside(run("suspended", 700, fast), "suspended"), "an overrun within the done bound is reported")
    check(outside(run("suspended", 1100, fast, [f"rbeat 1200 {line}"]), "suspended"),
          "an overrun before a read beat of the GEMM's operands is reported")
    check(outside(run("suspended", 1400, fast), "suspended"), "an overrun after the next job's first tile is reported")
    late = run("suspended", 1100, "write_latency 4\nwrite_latency_max 300\nbackpressure 0\n")
    check(outside(late, "suspended"), f"a done bound with the slowest write latency is reported {late}")
    stalled = run("suspended", 1100, "write_latency 4\nbackpressure 20\n")
    check(len(stalled) == 1 and "stalls 20 %" in stalled[0], f"a suspended window under stalls fails {stalled}")
    missing = run("suspended", 1100, None)
    check(len(missing) == 1 and "no write latency" in missing[0], f"a window without tb.cfg fails {missing}")
    unknown = run("running", 1100)
    check(len(unknown) == 1 and "no phase 'running'" in unknown[0], f"an unknown phase fails {unknown}")
    blocks = stim
    stim = stim.replace("m=96 n=96 a=0x80000000", "m=96 n=96 nb=3 a=0x80000000")
    wide = run("draining", 700)
    check(len(wide) == 1 and "does not store a block" in wide[0], f"a draining window of wide blocks fails {wide}")
    stim = blocks.replace("m=96 n=96 a=0x80000000", "m=96 n=96 kc=32 a=0x80000000")
    chunked = run("draining", 700)
    check(len(chunked) == 1 and "does not store a block" in chunked[0],
          f"a draining window of K chunks fails {chunked}")


def test_abort_window():
    """An ABORT placed by a case while a stopped GEMM drains its last tile, or once it is suspended."""
    stim = ("ctx 1 base=0x40000000 log2=4 control=1\nctx 2 base=0x40010000 log2=4 control=1\n"
            f"desc 1 0 {STOP_GEMM} m=96 n=96 a=0x80000000 b=0x80010000\n"
            f"desc 2 0 {STOP_GEMM} m=32 n=32 a=0x80020000 b=0x80030000\n"
            "sched abort_window 1 0 {phase}\n")
    abort = context_register(1, "MAR_CTX_ABORT")

    def run(phase, cycle, memory="write_latency 1000\nbackpressure 0\n", events=STOPPED):
        aborted = [f"write {cycle} {abort} 1", f"record_issue {cycle + 20} 1", f"record {cycle + 30} 1 0 4 0"]
        return short_trace(stim.format(phase=phase), context_setup(((1, 1, 6), (2, 1, 2))) + events + aborted,
                             memory)[0]

    def outside(problems, phase):
        return len(problems) == 1 and f"outside its {phase} window" in problems[0]

    check(run("draining", 500) == [], f"an ABORT while the third block is stored passes {run('draining', 500)}")
    check(outside(run("draining", 250), "draining"), "an ABORT 9 cycles after the tile end is reported")
    check(outside(run("draining", 1260, "write_latency 1000\nbackpressure 0\n"), "draining"),
          "an ABORT after the store can have its response is reported")
    fast = "write_latency 4\nbackpressure 0\n"
    check(run("suspended", 1100, fast) == [], f"an ABORT once the GEMM is done passes {run('suspended', 1100, fast)}")
    check(outside(run("suspended", 800, fast), "suspended"), "an ABORT within the done bound is reported")
    check(outside(run("suspended", 1390, fast), "suspended"), "an ABORT 10 cycles before the next job is reported")
    late = [e if e != "dispatch 250 2" else "dispatch 1150 2" for e in STOPPED]
    check(outside(run("suspended", 1100, fast, late), "suspended"),
          "an ABORT before the dispatch that suspends the GEMM is reported")
    problems = short_trace(stim.format(phase="suspended"), context_setup(((1, 1, 6), (2, 1, 2))) + STOPPED +
                             ["record_issue 1600 1", "record 1610 1 0 0 0"], fast)[0]
    check(any("no ABORT write" in p for p in problems), f"a case without its ABORT fails {problems}")


def test_within_budget():
    """A job charged below BUDGET, in a case that also reaches the charge it is written against."""
    # retired: context 1 is aborted at 1,100 while suspended and its record AW comes at 1,120, so it
    # is charged 1,070 cycles from its first tile at 50, and 1,350 up to context 2's first tile
    stim = ("ctx 1 base=0x40000000 log2=4 budget={budget} control=1\nctx 2 base=0x40010000 log2=4 control=1\n"
            f"desc 1 0 {STOP_GEMM} m=96 n=96 a=0x80000000 b=0x80010000\n"
            f"desc 2 0 {STOP_GEMM} m=32 n=32 a=0x80020000 b=0x80030000\n"
            "sched within_budget 1 0 retired\n")
    abort = context_register(1, "MAR_CTX_ABORT")
    budget_reg = context_register(1, "MAR_CTX_BUDGET")
    setup = context_setup(((1, 1, 6), (2, 1, 2)))

    def retired(budget, issue=1120, extra=()):
        events = setup + STOPPED + [f"write 1100 {abort} 1", f"record_issue {issue} 1", f"record {issue + 10} 1 0 4 0"]
        return short_trace(stim.format(budget=budget), events + list(extra))[0]

    check(retired(1200) == [], f"a retired job charged below BUDGET passes {retired(1200)}")
    problems = retired(1080)
    check(len(problems) == 1 and "job charged 1070 cycles" in problems[0],
          f"a charge within the margin of BUDGET is reported {problems}")
    problems = retired(1340)
    check(len(problems) == 1 and "point 'retired'" in problems[0],
          f"a case whose count up to the next job does not pass BUDGET is reported {problems}")
    problems = retired(1200, 1450)
    check(any("point 'retired'" in p for p in problems),
          f"a record after the next job's first tile is reported {problems}")
    problems = retired(1200, extra=[f"write 600 {budget_reg} 5000"])
    check(len(problems) == 1 and "while the job was pending" in problems[0],
          f"a BUDGET write while the job is pending fails {problems}")

    # arrival: context 1's first job is retired as BUDGET_ABORT at 1,100 while suspended, its second
    # job (two tiles) is rung at 1,150 with BUDGET 300, context 2 starts at 1,400, and the second job
    # runs from 1,620 to its record AW at 1,780
    stim = ("ctx 1 base=0x40000000 log2=4 budget=1000 control=5\nctx 2 base=0x40010000 log2=4 control=1\n"
            f"desc 1 0 {STOP_GEMM} m=96 n=96 a=0x80000000 b=0x80010000\n"
            f"desc 1 1 {STOP_GEMM} m=32 n=64 a=0x80040000 b=0x80050000\n"
            f"desc 2 0 {STOP_GEMM} m=32 n=32 a=0x80020000 b=0x80030000\n"
            "sched within_budget 1 1 arrival\n")

    def arrival(budget=300, rung=1150, second=1700, issue=1780, written=None):
        events = [e for e in STOPPED if e != "decision 1502 none"] + [
            "record_issue 1100 1", "record 1110 1 0 3 0", f"write {written or rung - 2} {budget_reg} {budget}",
            f"doorbell {rung} 1 2 1", "decision 1502 1", "dispatch 1600 1", "tile_start 1620", "tile_end 1683",
            f"tile_start {second}", f"tile_end {second + 63}", f"record_issue {issue} 1", f"decision {issue + 2} none",
            f"record {issue + 10} 1 1 0 0"]
        return short_trace(stim, setup + events)[0]

    check(arrival() == [], f"a job rung before the next job's first tile and charged below BUDGET passes {arrival()}")
    problems = arrival(rung=1090, written=1088)
    check(len(problems) == 1 and "point 'arrival'" in problems[0],
          f"a doorbell before the previous record AW is reported {problems}")
    problems = arrival(second=1680)
    check(len(problems) == 1 and "point 'arrival'" in problems[0],
          f"a count from the doorbell that does not pass before the last tile is reported {problems}")
    problems = arrival(budget=265)
    check(len(problems) == 1 and "point 'arrival'" in problems[0],
          f"a count from the doorbell that passes while the job waits is reported {problems}")
    problems = arrival(issue=1910)
    check(len(problems) == 1 and "job charged 290 cycles" in problems[0],
          f"a charge within the margin of BUDGET is reported {problems}")
    problems = arrival(written=1650)
    check(len(problems) == 1 and "while the job was pending" in problems[0],
          f"a BUDGET write while the job is pending fails {problems}")


def test_budget_naming():
    """ERR_STATUS[0] of a job that the model cannot time, and BUDGET writes between jobs."""
    rng = np.random.default_rng(29)
    memory = mm.Memory()
    big, *_ = make_gemm(rng, memory, 64, 64, 64, 0, 0, mm.OUT_INT8, {"shape": mm.SHAPE_FULL, "kc": 0})
    engine, _ = run_one(memory, [big], aborts={(0, 0): mm.ST_SW_ABORT}, budget=3000)
    check(engine.unsure_overrun == {0} and engine.err_status == 0,
          f"an aborted GEMM with a budget leaves ERR_STATUS[0] unknown {engine.unsure_overrun}")
    memory = mm.Memory()
    big, *_ = make_gemm(rng, memory, 64, 64, 64, 0, 0, mm.OUT_INT8, {"shape": mm.SHAPE_FULL, "kc": 0})
    engine = mm.Engine(memory, (), {(0, 0): mm.ST_SW_ABORT}, mm.FULL, {(0, 0)})
    context = mm.Context(0, 0x4000_0000, 4, budget=3000)
    engine.add_context(context)
    for w, value in enumerate(mm.encode_descriptor(big)):
        memory.write32(context.slot_addr(0) + 4 * w, value)
    engine.doorbell(0, 1)
    engine.run()
    check(not engine.unsure_overrun and engine.err_status == 0, "one named within its budget leaves it clear")

    # a first job of one small GEMM, then a job whose k-steps before its last tile pass 3,000
    # cycles, after BUDGET is written with 10,000 or not
    def second_job(written, within=()):
        memory = mm.Memory()
        small, *_ = make_gemm(rng, memory, 8, 8, 8, 0, 0, mm.OUT_INT8, {"shape": mm.SHAPE_FULL, "kc": 0})
        big, *_ = make_gemm(rng, memory, 64, 64, 1024, 0, 0, mm.OUT_INT8, {"shape": mm.SHAPE_FULL, "kc": 0})
        big["c"] += 0x800000
        engine = mm.Engine(memory, (), None, mm.FULL, within)
        context = mm.Context(0, 0x4000_0000, 4, control=mm.CTX_CONTROL_ENABLE | mm.CTX_CONTROL_OVERRUN_ABORT,
                             budget=3000)
        context.budget_writes = written
        engine.add_context(context)
        for i, d in enumerate([small, big]):
            for w, value in enumerate(mm.encode_descriptor(d)):
                memory.write32(context.slot_addr(i) + 4 * w, value)
        engine.doorbell(0, 2)
        engine.run()
        return engine

    engine = second_job({})
    check(records(engine) == [(0, mm.ST_OK), (1, mm.ST_BUDGET_ABORT)], f"the first BUDGET aborts {records(engine)}")
    engine = second_job({1: 10000})
    check(records(engine) == [(0, mm.ST_OK), (1, mm.ST_OK)] and engine.err_status == 0,
          f"a BUDGET written for the second job applies to it {records(engine)}")
    try:
        second_job({}, {(0, 1)})
        check(False, "a job named within its budget whose k-steps pass it is refused")
    except ValueError:
        check(True, "")

    # expansion: the write goes right before the held doorbell, and the named job is checked
    case = {"name": "t", "seed": 5, "within_budget": [{"ctx": 0, "index": 0, "point": "retired"},
                                                      {"ctx": 0, "index": 1, "point": "arrival"}],
            "contexts": [{"ctx": 0, "budget": 500, "control": 5,
                          "late_doorbell": {"from": 1, "trigger": "record 0 1 0"},
                          "budget_write": {"from": 1, "value": 700},
                          "descriptors": [{"type": "gemm", "m": 8, "n": 8, "k": 8, "flags": ["eoj"]},
                                          {"type": "gemm", "m": 8, "n": 8, "k": 8, "flags": ["eoj"]}]}]}
    with tempfile.TemporaryDirectory() as out:
        mar_case.expand(case, out)
        with open(os.path.join(out, "stim.txt")) as f:
            stim = f.read().split("\n")
    held = stim.index("defer_doorbell 0 record 0 1 0")
    check(stim[1] == "sched within_budget 0 1 arrival", f"the named job is checked from the trace {stim[:2]}")
    check(stim[held + 1] == "write_before_doorbell 0 0x820 0x2bc 0" and stim[held + 2] == "doorbell 0 2",
          f"the BUDGET write rides on the held doorbell {stim[held:held + 3]}")
    check("expect ERR_STATUS 0xf 0x0" in stim, "both jobs within their budget leave ERR_STATUS[0] clear")
    case["contexts"][0]["late_doorbell"] = {"from": 1, "trigger": "cycle any 0 5"}
    case["contexts"][0]["budget_write"]["from"] = 0
    try:
        with tempfile.TemporaryDirectory() as out:
            mar_case.expand(case, out)
        check(False, "a BUDGET write that no held doorbell carries is refused")
    except ValueError:
        check(True, "")
    case = {"name": "t", "seed": 5, "aborts": [{"ctx": 0, "index": 0}],
            "contexts": [{"ctx": 0, "budget": 500, "descriptors": [{"type": "gemm", "m": 8, "n": 8, "k": 8,
                                                                      "flags": ["eoj"]}]}]}
    try:
        with tempfile.TemporaryDirectory() as out:
            mar_case.expand(case, out)
        check(False, "an aborted job with a budget must leave ERR_STATUS[0] out or be named within")
    except ValueError:
        check(True, "")


def main():
    for test in (test_integer_gemm, test_round_shift, test_bias_wrap, test_decode_checks, test_tile_count,
                 test_skipped_and_semaphores, test_dma_error, test_aborts, test_abort_case, test_record_miss, test_int4_unpack, test_fp8_decode, test_fp8_encode,
                 test_fp8_order, test_fp8_corners, test_fp8_engine, test_clamp_order, test_sched_model,
                 test_sched_samples, test_sched_corrections, test_start_check, test_standby_kept,
                 test_doorbell_order, test_held_job_end, test_stop_conditions, test_stopped_dispatch,
                 test_blocked_release, test_decision_span, test_overrun_window, test_abort_window,
                 test_within_budget, test_budget_naming):
        try:
            test()
        except Exception as error:  # a crash is a failure
            failures.append(f"{test.__name__} raised {error!r}")
    for text in failures:
        print(f"FAIL {text}")
    print(f"{'PASS' if not failures else 'FAIL'} test-model checks={counted[0]} failed={len(failures)}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
