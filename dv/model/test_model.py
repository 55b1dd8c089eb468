import os
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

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


def make_gemm(rng, memory, m, n, k, trans_a, trans_b, fmt_out, options):
    a = rng.integers(-128, 128, size=(m, k)).astype(np.int8)
    b = rng.integers(-128, 128, size=(k, n)).astype(np.int8)
    a_rows = a.T if trans_a else a
    b_rows = b.T if trans_b else b
    base = 0x12_0000_0000 + int(rng.integers(0, 4096))
    d = {"type": mm.DESC_GEMM, "flags": mm.FLAG_END_OF_JOB, "fmt_out": fmt_out, "trans_a": trans_a,
         "trans_b": trans_b, "m": m, "n": n, "k": k, "mb": 1, "nb": 1}
    d.update(options)
    d["a"], d["a_stride"] = base, a_rows.shape[1] + int(rng.integers(0, 9))
    d["b"], d["b_stride"] = base + 0x100000 + 3, b_rows.shape[1] + int(rng.integers(0, 9))
    d["c"], d["c_stride"] = base + 0x200000 + 5, n * mm.out_bytes(fmt_out) + int(rng.integers(0, 9))
    d["bias"], d["scale"] = base + 0x300000 + 1, base + 0x400000 + 2
    memory.write_rows(d["a"], d["a_stride"], np.ascontiguousarray(a_rows).view(np.uint8))
    memory.write_rows(d["b"], d["b_stride"], np.ascontiguousarray(b_rows).view(np.uint8))
    bias = rng.integers(-(1 << 31), 1 << 31, size=n)
    mult = rng.integers(-(1 << 15), 1 << 15, size=n)
    shift = rng.integers(0, 32, size=n)
    memory.write(d["bias"], bias.astype("<i4").view(np.uint8))
    memory.write(d["scale"], ((mult & 0xFFFF) | (shift << 16)).astype("<u4").view(np.uint8))
    return d, a, b, bias, mult, shift


def run_one(memory, descriptors, window=(0, mm.SPAD_HALF_LINES), sems=None, errors=()):
    engine = mm.Engine(memory, errors)
    context = mm.Context(0, 0x4000_0000, 4, window)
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
    rng = np.random.default_rng(3)
    shapes = [(1, 1, 1), (3, 5, 7), (33, 31, 32), (17, 40, 65)]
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
                                                               fmt_out, options)
                        engine, _ = run_one(memory, [d])
                        check(records(engine) == [(0, mm.ST_OK)], f"gemm {m}x{n}x{k} status")
                        full = dict({"bias_en": 0, "scale_en": 0, "relu": 0, "clamp_en": 0}, **d)
                        ob = mm.out_bytes(fmt_out)
                        for i in range(m):
                            row = memory.read(d["c"] + i * d["c_stride"], n * ob)
                            got = row.view(np.int8 if ob == 1 else "<i4")
                            for j in range(n):
                                acc = sum(int(a[i, x]) * int(b[x, j]) for x in range(k))
                                want = python_post(acc, full, int(bias[j]), int(mult[j]), int(shift[j]))
                                if int(got[j]) != want:
                                    check(False, f"gemm {m}x{n}x{k} ta={trans_a} tb={trans_b} out={fmt_out} "
                                                 f"{options} at ({i},{j}): {int(got[j])} != {want}")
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
            "fmt_out": 0, "shape": 0, "kc": 0, "sem": 0}
    window = (0, mm.SPAD_HALF_LINES)
    check(mm.decode_check(base, window) is None, "plain GEMM decodes")
    bad = [
        {"type": 4}, {"m": 0}, {"n": 0}, {"k": 0}, {"mb": 0}, {"nb": 0}, {"fmt_a": mm.FMT_INT4},
        {"fmt_b": mm.FMT_E4M3}, {"fmt_out": mm.OUT_FP32}, {"fmt_out": 5}, {"shape": mm.SHAPE_HALF},
        {"shape": 3}, {"k": 64, "kc": 32},
    ]
    for change in bad:
        check(mm.decode_check(dict(base, **change), window) == mm.ST_DECODE_ERROR, f"decode error for {change}")
    check(mm.decode_check(dict(base, k=64, kc=64), window) is None, "Kc equal to K is accepted")
    check(mm.decode_check(dict(base, k=64, kc=100), window) is None, "Kc above K is accepted")
    check(mm.decode_check(base, (8000, 193)) == mm.ST_DECODE_ERROR, "window past the half")
    check(mm.decode_check(base, (8000, 192)) is None, "window at the end of the half")
    check(mm.decode_check(base, (0, 31)) == mm.ST_DECODE_ERROR, "B panel larger than window")
    check(mm.decode_check({"type": mm.DESC_SEM_WAIT, "sem": 32}, window) == mm.ST_DECODE_ERROR, "semaphore range")
    bench = dict(base, m=256, n=256, k=1024, mb=1, nb=8)
    check(mm.window_lines_needed(bench) == (2624, 8192), f"benchmark window {mm.window_lines_needed(bench)}")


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


def test_int4_unpack():
    raw = np.array([[0x21, 0xF3, 0x08]], dtype=np.uint8)
    got = mm.unpack_int4(raw, 5).tolist()
    check(got == [[1, 2, 3, -1, -8]], f"INT4 unpack with odd K {got}")


def f32_loop(a, b, kc):
    """Scalar FP32 reference of the stated order."""
    m, k = a.shape
    n = b.shape[1]
    out = np.zeros((m, n), dtype=np.float32)
    chunk = k if kc == 0 or kc >= k else kc
    for i in range(m):
        for j in range(n):
            total = None
            for start in range(0, k, chunk):
                accs = [np.float32(0), np.float32(0)]
                for x in range(start, min(start + chunk, k)):
                    accs[(x - start) & 1] = np.float32(accs[(x - start) & 1] + np.float32(a[i, x] * b[x, j]))
                part = np.float32(accs[0] + accs[1])
                total = part if total is None else np.float32(total + part)
            out[i, j] = total
    return out


def same_f32(x, y):
    return np.array_equal(np.isnan(x), np.isnan(y)) and np.array_equal(
        np.where(np.isnan(x), 0, x).view(np.uint32), np.where(np.isnan(y), 0, y).view(np.uint32))


def test_fp8():
    rng = np.random.default_rng(11)
    with np.errstate(invalid="ignore", over="ignore"):
        for fmt_a, fmt_b, kc in ((mm.FMT_E4M3, mm.FMT_E4M3, 0), (mm.FMT_E5M2, mm.FMT_E4M3, 4),
                                 (mm.FMT_E5M2, mm.FMT_E5M2, 3)):
            a_codes = rng.integers(0, 256, size=(5, 9)).astype(np.uint8)
            b_codes = rng.integers(0, 256, size=(9, 6)).astype(np.uint8)
            a_codes[a_codes == 0x7F] = 0x11
            b_codes[b_codes == 0x7F] = 0x22
            got = mm.gemm_fp8(a_codes, b_codes, fmt_a, fmt_b, kc)
            want = f32_loop(mm.fp8_to_f32(a_codes, fmt_a), mm.fp8_to_f32(b_codes, fmt_b), kc)
            check(same_f32(got, want), f"FP8 order fmt {fmt_a}x{fmt_b} kc {kc}")
        nan_e4m3 = np.array([[0x7F]], dtype=np.uint8)
        inf_e5m2 = np.array([[0x7C]], dtype=np.uint8)
        zero = np.array([[0x00]], dtype=np.uint8)
        check(np.isnan(mm.gemm_fp8(nan_e4m3, inf_e5m2, mm.FMT_E4M3, mm.FMT_E5M2))[0, 0], "E4M3 NaN x E5M2 inf")
        check(np.isnan(mm.gemm_fp8(zero, inf_e5m2, mm.FMT_E4M3, mm.FMT_E5M2))[0, 0], "0 x inf is NaN")
        nan_bits = mm.gemm_fp8(nan_e4m3, inf_e5m2, mm.FMT_E4M3, mm.FMT_E5M2).view(np.uint32)[0, 0]
        check(nan_bits == 0x7FC00000, "NaN is canonical")
        d = {"bias_en": 0, "scale_en": 0, "relu": 0, "fmt_out": mm.OUT_E4M3}
        out = mm.post_fp(np.array([[1e6, -1e6]], dtype=np.float32), d, None, None)
        check(out.astype(np.float32).tolist() == [[448.0, -448.0]], "E4M3 output saturates")
        d["fmt_out"] = mm.OUT_E5M2
        out = mm.post_fp(np.array([[1e6]], dtype=np.float32), d, None, None)
        check(out.astype(np.float32).tolist() == [[57344.0]], "E5M2 output saturates")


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


def main():
    for test in (test_integer_gemm, test_round_shift, test_bias_wrap, test_decode_checks,
                 test_skipped_and_semaphores, test_dma_error, test_int4_unpack, test_fp8, test_sched_model):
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
