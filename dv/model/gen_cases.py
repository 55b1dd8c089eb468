import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import mar_model as mm  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
EOJ = ["eoj"]
EOJ_IRQ = ["eoj", "irq"]


def gemm(m, n, k, flags=EOJ, **options):
    return dict({"type": "gemm", "m": m, "n": n, "k": k, "flags": flags}, **options)


def one(name, seed, descriptors, **extra):
    return dict({"name": name, "seed": seed, "contexts": [{"ctx": 0, "descriptors": descriptors}]}, **extra)


def cases():
    out = []

    # shapes
    out.append(one("gemm_1x1x1", 1, [gemm(1, 1, 1, EOJ_IRQ)]))
    out.append(one("gemm_1x33x1", 2, [gemm(1, 33, 1, EOJ_IRQ)]))
    out.append(one("gemm_33x1x65", 3, [gemm(33, 1, 65, EOJ_IRQ, unaligned=True)]))
    out.append(one("gemm_100x70x45", 4, [gemm(100, 70, 45, EOJ_IRQ, unaligned=True, stride_pad="random")]))
    index = 0
    for m in (31, 32, 33):
        for n in (31, 32, 33):
            for k in (31, 32, 33):
                layout = {"trans_a": index & 1, "trans_b": (index >> 1) & 1}
                out.append(one(f"gemm_{m}x{n}x{k}", 100 + index,
                               [gemm(m, n, k, EOJ_IRQ, unaligned=bool(index % 3), stride_pad=index % 5, **layout)]))
                index += 1

    # layouts, addresses and strides
    for name, ta, tb in (("gemm_trans_a", 1, 0), ("gemm_trans_b", 0, 1), ("gemm_trans_ab", 1, 1)):
        out.append(one(name, 20 + ta + 2 * tb,
                       [gemm(45, 37, 70, EOJ_IRQ, trans_a=ta, trans_b=tb, unaligned=True, stride_pad="random")]))
    out.append(one("gemm_high_addresses", 25, [gemm(64, 50, 100, EOJ_IRQ, unaligned=True, stride_pad="random")],
                   high_addresses=True))
    out.append(one("gemm_sparse_k1024", 26, [gemm(40, 36, 1024, EOJ_IRQ, data="sparse", trans_b=1)]))

    # post-processing
    out.append(one("post_int8_all", 30, [gemm(70, 45, 100, EOJ_IRQ, bias=[-20000, 20000],
                                             scale=[[-32768, 32767], [10, 18]], relu=1, clamp=[-100, 90],
                                             unaligned=True, stride_pad="random")]))
    out.append(one("post_int8_scale", 31, [gemm(33, 64, 65, EOJ_IRQ, scale=[[1, 32767], [12, 20]],
                                               bias=[-5000, 5000], trans_a=1)]))
    out.append(one("post_int32_bias_scale", 32, [gemm(33, 40, 65, EOJ_IRQ, out="int32", bias=[-(1 << 31),
                                                                                             (1 << 31) - 1],
                                                      scale=[[-32768, 32767], [0, 31]], unaligned=True,
                                                      stride_pad="random")]))
    out.append(one("post_int32_saturate", 33, [gemm(32, 33, 200, EOJ_IRQ, out="int32", data="extreme",
                                                   bias=[(1 << 31) - 4096, (1 << 31) - 1],
                                                   scale=[[16384, 32767], [0, 2]])]))
    out.append(one("post_clamp_inverted", 34, [gemm(31, 31, 31, EOJ_IRQ, out="int32", clamp=[50, -50], relu=1)]))
    out.append(one("post_int32_plain", 35, [gemm(32, 32, 1024, EOJ_IRQ, out="int32", data="extreme")]))

    # several contexts posting at once
    contexts = []
    for ctx, prio in ((3, 7), (9, 1), (17, 4), (30, 1)):
        contexts.append({"ctx": ctx, "priority": prio, "descriptors": [
            gemm(40, 33, 50, ["irq"], unaligned=True), {"type": "nop", "flags": EOJ},
            gemm(20, 70, 33, EOJ_IRQ, out="int32", bias=[-1000, 1000])]})
    out.append({"name": "multi_ctx_fp", "seed": 40, "contexts": contexts, "sched_check": True})

    # scheduler disciplines with 32 contexts rung back to back
    rng = np.random.default_rng(50)
    for discipline in ("fp", "rm", "edf"):
        contexts = []
        for ctx in range(32):
            contexts.append({"ctx": ctx, "priority": int(rng.integers(0, 8)), "period": int(rng.integers(1, 8)) * 100,
                             "deadline": int(rng.integers(1, 6)) * 20000, "ring_log2": 1,
                             "descriptors": [gemm(8, 8, 16, EOJ_IRQ)]})
        out.append({"name": f"sched_32ctx_{discipline}", "seed": 51, "discipline": discipline,
                    "contexts": contexts, "sched_check": True, "max_cycles": 400000})
    contexts = []
    for ctx, deadline in enumerate((9000, 2000, 12000, 2000, 30000, 4000)):
        contexts.append({"ctx": ctx, "deadline": deadline, "descriptors": [gemm(16, 16, 32, EOJ_IRQ)]})
    out.append({"name": "sched_edf_wrap", "seed": 52, "discipline": "edf", "time": (1 << 48) - 6000,
                "contexts": contexts, "sched_check": True})

    # descriptor errors and SKIPPED propagation
    out.append({"name": "decode_skip", "seed": 60, "sems": {2: 0}, "contexts": [
        {"ctx": 0, "ring_log2": 4, "descriptors": [
            gemm(0, 8, 8, []), gemm(8, 8, 8, []), {"type": "signal", "sem": 2, "flags": []},
            {"type": "nop", "flags": EOJ_IRQ},
            gemm(12, 9, 40, EOJ),
            {"type": "raw", "code": 7, "flags": EOJ},
            gemm(8, 8, 8, EOJ, fmt_a="e4m3", fmt_b="e4m3"),
            gemm(8, 8, 64, EOJ, kc=32),
            gemm(8, 8, 8, EOJ, shape="half"),
            gemm(8, 8, 8, EOJ, out="fp32"),
            gemm(8, 8, 8, EOJ, fmt_a="int4"),
            {"type": "wait", "sem": 40, "flags": []}, {"type": "nop", "flags": EOJ},
            {"type": "nop", "flags": EOJ_IRQ}]},
        {"ctx": 1, "window": [0, 160], "descriptors": [gemm(64, 64, 64, EOJ), gemm(4, 4, 4, EOJ_IRQ)]},
        {"ctx": 2, "window": [8000, 300], "descriptors": [gemm(4, 4, 4, EOJ_IRQ)]}]})
    out.append({"name": "semaphores", "seed": 61, "sems": {5: 0, 6: 0xFFFFFFFF}, "contexts": [
        {"ctx": 0, "priority": 0, "descriptors": [{"type": "wait", "sem": 5, "target": 1, "flags": []},
                                                  gemm(16, 16, 16, EOJ_IRQ)]},
        {"ctx": 1, "priority": 1, "descriptors": [gemm(33, 33, 33, []),
                                                  {"type": "signal", "sem": 5, "flags": EOJ},
                                                  {"type": "signal", "sem": 6, "flags": ["fence"]},
                                                  {"type": "wait", "sem": 6, "target": 0, "flags": EOJ_IRQ}]}]})
    out.append({"name": "dma_read_error", "seed": 62, "contexts": [
        {"ctx": 0, "descriptors": [gemm(40, 40, 64, [], error={"operand": "a", "resp": "slverr"}),
                                   {"type": "nop", "flags": EOJ_IRQ}, gemm(20, 20, 20, EOJ_IRQ)]},
        {"ctx": 4, "descriptors": [gemm(30, 20, 50, EOJ_IRQ, error={"operand": "b", "resp": "decerr"}),
                                   gemm(10, 10, 10, EOJ_IRQ)]}]})
    out.append({"name": "dma_write_error", "seed": 63, "contexts": [
        {"ctx": 0, "descriptors": [gemm(40, 40, 64, [], error={"operand": "c", "resp": "decerr"}),
                                   {"type": "nop", "flags": EOJ}, gemm(20, 20, 20, EOJ_IRQ)]}]})

    # rings, interrupts, deadline, reset, latency
    out.append({"name": "ring_wrap", "seed": 70, "contexts": [
        {"ctx": 5, "ring_log2": 1, "ring_offset": 3, "descriptors": [
            gemm(8, 8, 8, EOJ), {"type": "nop", "flags": EOJ_IRQ}, gemm(9, 7, 5, []), gemm(5, 9, 7, EOJ),
            {"type": "nop", "flags": EOJ}]}]})
    contexts = []
    for ctx in (0, 7, 8, 15, 20, 31):
        contexts.append({"ctx": ctx, "descriptors": [{"type": "nop", "flags": EOJ_IRQ if ctx != 20 else EOJ}]})
    out.append({"name": "irq_groups", "seed": 71, "irq_enable": 0x80008081, "contexts": contexts})
    out.append({"name": "deadline_miss", "seed": 72, "err_care": 0xD, "contexts": [
        {"ctx": 2, "deadline": 1, "deadline_miss": True, "descriptors": [gemm(64, 64, 256, EOJ_IRQ)]}]})
    out.append(one("reset_mid_gemm", 73, [gemm(100, 70, 45, EOJ_IRQ, unaligned=True)], reset_after=2500))
    out.append(one("reset_early", 74, [gemm(33, 33, 33, EOJ_IRQ)], reset_after=40))
    out.append(one("latency_200_backpressure", 75, [gemm(100, 70, 45, EOJ_IRQ, unaligned=True, stride_pad="random")],
                   memory={"read_latency": 200, "write_latency": 200, "backpressure": 50}))
    out.append(one("in_order_memory", 76, [gemm(64, 64, 64, EOJ_IRQ, trans_b=1)],
                   memory={"read_latency": 5, "write_latency": 3, "backpressure": 0, "reorder": 0,
                           "interleave": 0}))
    out.append({"name": "register_access", "seed": 77, "contexts": [], "prologue": [
        "expect ID 0xffffffff 0x4d415231",
        "expect CONFIG 0xffffff 0x202020",
        "raw_write 0x7fc 0x1 2",
        "raw_read 0x7fc 0x0 0x0 2",
        "reg ID 0x0",
        "expect ID 0xffffffff 0x4d415231",
        "reg TIME_HI 0x1234",
        "reg TIME_LO 0x89abcdef",
        "expect TIME_LO 0x0 0x0",
        "expect TIME_HI 0xffff 0x1234",
        "reg IRQ_ENABLE 0xa5a5a5a5",
        "expect IRQ_ENABLE 0xffffffff 0xa5a5a5a5",
        "expect IRQ_STATUS 0xffffffff 0x0",
        "expect ERR_STATUS 0xf 0x0",
        "expect STATUS 0x1 0x0"]})

    # benchmark, A stored M x K and B stored N x K, then the other three layouts
    bench_memory = {"read_latency": 200, "write_latency": 200, "backpressure": 0, "reorder": 1, "interleave": 0}
    out.append(one("bench_256x256x1024", 90, [gemm(256, 256, 1024, EOJ_IRQ, trans_b=1, nb=8)],
                   memory=bench_memory, util_macs=256 * 256 * 1024, max_cycles=600000))
    for seed, suffix, ta, tb in ((91, "a_mk_b_kn", 0, 0), (92, "a_km_b_kn", 1, 0), (93, "a_km_b_nk", 1, 1)):
        out.append(one(f"bench_256x256x1024_{suffix}", seed,
                       [gemm(256, 256, 1024, EOJ_IRQ, trans_a=ta, trans_b=tb, nb=8)],
                       memory=bench_memory, util_macs=256 * 256 * 1024, max_cycles=600000))
    out += format_cases()
    return out


FP8_PAIRS = (("e4m3", "e4m3"), ("e4m3", "e5m2"), ("e5m2", "e4m3"), ("e5m2", "e5m2"))
LAYOUTS = ((0, 0), (1, 0), (0, 1), (1, 1))
FAST_MEMORY = {"read_latency": 4, "write_latency": 4, "backpressure": 0}


def fp8(fmt_a, fmt_b, out, m, n, k, flags=EOJ, **options):
    return gemm(m, n, k, flags, fmt_a=fmt_a, fmt_b=fmt_b, out=out, **options)


def size_sweep(sizes, make):
    """One GEMM per size, cycling through the operand layouts; the ragged last size gets the post steps."""
    descriptors = []
    for index, (m, n, k) in enumerate(sizes):
        trans_a, trans_b = LAYOUTS[index % 4]
        last = index == len(sizes) - 1
        flags = EOJ_IRQ if last else EOJ
        extra = {"unaligned": bool(index % 2), "stride_pad": "random" if last else index % 3, "fill_gaps": True}
        descriptors.append(make(index, m, n, k, flags, trans_a=trans_a, trans_b=trans_b, **extra))
    return descriptors


def int_post(out_format):
    if out_format == "int8":
        return {"bias": [-3000, 3000], "scale": [[1, 32767], [8, 14]], "relu": 1, "clamp": [-100, 90]}
    return {"bias": [-(1 << 20), 1 << 20], "scale": [[-32768, 32767], [0, 12]]}


def fp_post(out_format):
    if out_format == "fp32":
        return {"bias": [-50.0, 50.0], "scale": [-4.0, 4.0], "clamp": [-300.0, 2000.0]}
    top = 400.0 if out_format == "e4m3" else 50000.0
    return {"bias": [-2.0, 2.0], "scale": [0.25, 30.0], "relu": 1, "clamp": [-1.0, top]}


def format_cases():
    out = []
    cube = [(1, 1, 1), (31, 31, 31), (32, 32, 32), (33, 33, 33), (100, 70, 45)]

    # every mode and output format at the edge sizes, in both layouts of each operand
    int_modes = (("int8", "int8", ("int32",)), ("int8", "int4", ("int8", "int32")),
                 ("int4", "int4", ("int8", "int32")))
    seed = 200
    for fmt_a, fmt_b, outputs in int_modes:
        for out_format in outputs:
            def make(index, m, n, k, flags, **extra):
                post = int_post(out_format) if index == len(cube) - 1 else {}
                return gemm(m, n, k, flags, fmt_a=fmt_a, fmt_b=fmt_b, out=out_format, **post, **extra)
            tag = f"{fmt_a}x{fmt_b[3:]}"
            out.append(one(f"fmt_{tag}_{out_format}", seed, size_sweep(cube, make)))
            seed += 1
    for fmt_a, fmt_b in FP8_PAIRS:
        for out_format in ("fp32", "e4m3", "e5m2"):
            def make(index, m, n, k, flags, **extra):
                post = fp_post(out_format) if index == len(cube) - 1 else {}
                data = "random" if out_format == "fp32" and index % 2 else "gauss"
                return fp8(fmt_a, fmt_b, out_format, m, n, k, flags, data=data, **post, **extra)
            out.append(one(f"fmt_{fmt_a}x{fmt_b}_{out_format}", seed, size_sweep(cube, make)))
            seed += 1

    # every shape with each operand family
    shape_sizes = [(1, 1, 1), (15, 15, 15), (16, 16, 16), (17, 17, 17), (31, 31, 31), (33, 33, 33), (100, 70, 45)]
    seed = 300
    for shape in ("full", "half", "quarter"):
        for family in ("int8", "int4", "fp8"):
            def make(index, m, n, k, flags, **extra):
                blocks = {"mb": 2, "nb": 2} if index == len(shape_sizes) - 1 else {}
                if family == "int8":
                    return gemm(m, n, k, flags, shape=shape, out=("int8", "int32")[index % 2], **blocks, **extra)
                if family == "int4":
                    return gemm(m, n, k, flags, shape=shape, fmt_a=("int8", "int4")[index % 2], fmt_b="int4",
                                out=("int32", "int8")[index % 2], **blocks, **extra)
                fmt_a, fmt_b = FP8_PAIRS[index % 4]
                return fp8(fmt_a, fmt_b, ("fp32", "e4m3", "e5m2")[index % 3], m, n, k, flags, shape=shape,
                           data="gauss", **blocks, **extra)
            out.append(one(f"shape_{shape}_{family}", seed, size_sweep(shape_sizes, make)))
            seed += 1

    # quarter-shape tiles side by side sharing output lines
    descriptors = []
    for n, nb in ((32, 2), (40, 3)):
        descriptors.append(gemm(16, n, 64, EOJ, shape="quarter", nb=nb, out="int8"))
        descriptors.append(fp8("e4m3", "e4m3", "e4m3", 16, n, 64, shape="quarter", nb=nb, data="gauss"))
        descriptors.append(fp8("e5m2", "e4m3", "e5m2", 16, n, 64, shape="quarter", nb=nb, data="gauss",
                               stride_pad=3))
    descriptors[-1]["flags"] = EOJ_IRQ
    out.append(one("review_r2_quarter_byte_out", 320, descriptors))

    # odd INT4 rows: pad nibbles and row starts in every layout
    descriptors = []
    for index, (m, n, k) in enumerate(((9, 13, 1), (9, 13, 7), (13, 9, 33), (33, 17, 45))):
        for fmt_a in ("int8", "int4"):
            trans_a, trans_b = LAYOUTS[(index + (fmt_a == "int4")) % 4]
            descriptors.append(gemm(m, n, k, EOJ, fmt_a=fmt_a, fmt_b="int4", out="int32", trans_a=trans_a,
                                    trans_b=trans_b, unaligned=True, stride_pad=index, fill_gaps=True))
    out.append(one("int4_odd_k", 330, descriptors))

    out += fp8_special_cases()
    out += kchunk_cases()
    out += switch_cases()

    # large GEMMs in the other operand families, utilization printed without a target
    bench_memory = {"read_latency": 200, "write_latency": 200, "backpressure": 0, "reorder": 1, "interleave": 0}
    out.append(one("bench_int4_256x256x1024", 390,
                   [gemm(256, 256, 1024, EOJ_IRQ, fmt_a="int4", fmt_b="int4", trans_b=1, nb=8)],
                   memory=bench_memory, util_report=2048, max_cycles=600000))
    out.append(one("bench_fp8_256x256x1024", 391,
                   [fp8("e4m3", "e4m3", "e4m3", 256, 256, 1024, EOJ_IRQ, trans_b=1, nb=8, data="gauss",
                        scale=[0.03, 0.06])],
                   memory=bench_memory, util_report=1024, max_cycles=600000))
    return out


def fp8_special_cases():
    out = []
    nan_e4m3, nan_e4m3_negative, inf, inf_negative = 0x7F, 0xFF, 0x7C, 0xFC

    # E4M3 NaN in A against E5M2 infinities in B, and each alone
    inject = [["a", 0, 0, nan_e4m3], ["b", 0, 3, inf], ["a", 2, 4, nan_e4m3_negative], ["b", 4, 5, inf_negative],
              ["b", 6, 7, inf], ["a", 9, 10, nan_e4m3]]
    descriptors = [fp8("e4m3", "e5m2", out_format, 33, 33, 33, data="gauss", inject=inject, trans_a=index & 1,
                       trans_b=index >> 1)
                   for index, out_format in enumerate(("fp32", "e4m3", "e5m2"))]
    out.append(one("fp8_nan_e4m3_inf_e5m2", 340, descriptors))

    # zero of either sign times infinity, in a row that otherwise gives infinities
    inject = [["a", 1, 2, 0x00], ["b", 2, 0, inf], ["b", 2, 1, inf], ["b", 2, 2, inf_negative],
              ["a", 3, 6, 0x80], ["b", 6, 7, inf_negative], ["b", 6, 8, inf]]
    descriptors = [fp8(fmt_a, "e5m2", out_format, 20, 24, 40, data="gauss", inject=inject)
                   for fmt_a, out_format in (("e5m2", "fp32"), ("e4m3", "fp32"), ("e5m2", "e5m2"))]
    out.append(one("fp8_inf_times_zero", 341, descriptors))

    # opposite infinities in e and o, in one of them, across chunks, and equal infinities
    inject = [["b", 0, 1, inf], ["b", 1, 1, inf_negative], ["b", 0, 2, inf], ["b", 2, 2, inf_negative],
              ["b", 0, 3, inf], ["b", 9, 3, inf_negative], ["b", 3, 4, inf], ["b", 6, 4, inf],
              ["b", 5, 5, inf_negative], ["b", 20, 5, inf_negative]]
    descriptors = [fp8("e4m3", "e5m2", "fp32", 24, 8, 24, data="gauss", data_a="positive", inject=inject, kc=kc)
                   for kc in (0, 8)]
    descriptors.append(fp8("e5m2", "e5m2", "e5m2", 24, 8, 24, data="gauss", data_a="positive", inject=inject,
                           kc=8))
    out.append(one("fp8_inf_both_signs", 342, descriptors))

    # subnormal operands, scaled up for FP8 outputs
    descriptors = [fp8(fmt_a, fmt_b, "fp32", 33, 33, 40, data="subnormal") for fmt_a, fmt_b in FP8_PAIRS]
    descriptors.append(fp8("e4m3", "e4m3", "e4m3", 33, 33, 40, data="subnormal",
                           scale={"values": [2.0 ** 4, 2.0 ** 8]}))
    descriptors.append(fp8("e5m2", "e5m2", "e5m2", 33, 33, 40, data="subnormal",
                           scale={"values": [2.0 ** 8, 2.0 ** 12]}))
    out.append(one("fp8_subnormal_inputs", 343, descriptors))

    # FP32 overflow to infinity from scale and from bias
    scale = {"values": [1e30, -1e30, 3e27, 1.0, -2e28, 1e-30]}
    bias = {"values": [3.4e38, -3.4e38, 0.0, 3.0e38, -1.0, 1e38]}
    descriptors = [fp8("e5m2", "e5m2", out_format, 32, 36, 33, data="large", scale=scale)
                   for out_format in ("fp32", "e4m3", "e5m2")]
    descriptors.append(fp8("e5m2", "e4m3", "fp32", 32, 36, 33, data="large", bias=bias, scale={"values": [1e28]}))
    out.append(one("fp8_fp32_overflow", 344, descriptors))

    # outputs beyond the largest finite FP8 value, and NaN and infinity reaching FP8 outputs
    descriptors = [fp8("e4m3", "e4m3", "e4m3", 33, 40, 64, data="gauss", scale=[20.0, 200.0]),
                   fp8("e5m2", "e5m2", "e5m2", 33, 40, 64, data="random"),
                   fp8("e5m2", "e4m3", "e4m3", 33, 40, 64, data="random"),
                   fp8("e5m2", "e5m2", "e4m3", 33, 40, 64, data="special"),
                   fp8("e4m3", "e5m2", "e5m2", 33, 40, 64, data="special", relu=1)]
    out.append(one("fp8_saturate_out", 345, descriptors))

    # ReLU and clamp order, inverted bounds, NaN through both
    descriptors = [fp8("e4m3", "e5m2", "fp32", 33, 33, 33, data="special", relu=1, clamp=[-3.0, 5.0]),
                   fp8("e5m2", "e4m3", "fp32", 33, 33, 33, data="special", clamp=[4.0, -4.0]),
                   fp8("e4m3", "e4m3", "e5m2", 33, 33, 33, data="gauss", bias=[-8.0, 8.0], relu=1,
                       clamp=[1.0, 3.5]),
                   fp8("e5m2", "e5m2", "fp32", 33, 33, 33, data="sparse", scale=[-2.0, -0.5])]
    out.append(one("fp8_relu_clamp", 346, descriptors))
    return out


def kchunk_cases():
    out = []
    descriptors = []
    for index, kc in enumerate((1, 32, 33, 99)):
        post = {"bias": [-5000, 5000], "scale": [[1, 32767], [10, 16]]} if index % 2 else {}
        descriptors.append(gemm(40, 36, 100, EOJ, kc=kc, out=("int32", "int8")[index % 2],
                                trans_a=index & 1, trans_b=index >> 1, **post))
    out.append(one("kchunk_int8", 350, descriptors))

    descriptors = []
    for index, kc in enumerate((1, 32, 33, 99)):
        fmt_a, fmt_b = FP8_PAIRS[index]
        descriptors.append(fp8(fmt_a, fmt_b, "fp32", 40, 36, 100, kc=kc, data="random", trans_a=index & 1,
                               trans_b=index >> 1))
    descriptors.append(fp8("e4m3", "e5m2", "e4m3", 40, 36, 100, kc=33, data="gauss", bias=[-4.0, 4.0],
                           scale=[0.05, 0.5]))
    descriptors.append(fp8("e5m2", "e5m2", "fp32", 40, 36, 100, kc=32, shape="half", data="random"))
    out.append(one("kchunk_fp8", 351, descriptors))

    # K sweep over three M tiles with chunks, INT32 outputs (K of 1 cannot be chunked)
    descriptors = [gemm(96, 32, k, EOJ, out="int32", kc=kc)
                   for k, kc in ((1, 1), (2, 1), (31, 16), (32, 31), (33, 32), (64, 32), (96, 33))]
    descriptors += [fp8("e5m2", "e4m3", "fp32", 96, 32, k, kc=kc, data="random")
                    for k, kc in ((2, 1), (33, 32), (96, 33))]
    out.append(one("review_r1_kchunk_int32", 352, descriptors))

    # the window rule at its boundary, with and without partial sums, and the mode checks
    fits = [gemm(40, 40, 100, EOJ, kc=33, mb=2, nb=2, out="int32"),
            fp8("e4m3", "e5m2", "e4m3", 20, 40, 64, shape="quarter", nb=3, data="gauss"),
            fp8("e5m2", "e5m2", "fp32", 40, 40, 33, kc=32, shape="half", mb=3, data="gauss")]
    contexts = []
    first = 0
    for index, d in enumerate(fits):
        fields = {"m": d["m"], "n": d["n"], "k": d["k"], "kc": d.get("kc", 0), "mb": d.get("mb", 1),
                  "nb": d.get("nb", 1), "shape": {"full": 0, "half": 1, "quarter": 2}[d.get("shape", "full")],
                  "fmt_out": {"int32": 1, "e4m3": 3, "fp32": 2}[d["out"]],
                  "trans_a": d.get("trans_a", 0), "trans_b": d.get("trans_b", 0)}
        need = max(mm.window_lines_needed(fields))
        contexts.append({"ctx": 2 * index, "window": [first, need], "descriptors": [dict(d, flags=EOJ_IRQ)]})
        first += need
        short = [dict(d, flags=[]), {"type": "nop", "flags": EOJ}, gemm(4, 4, 4, EOJ_IRQ)]
        contexts.append({"ctx": 2 * index + 1, "window": [first, need - 1], "descriptors": short})
        first += need
    bad = [gemm(8, 8, 8, EOJ, fmt_a="int4", fmt_b="int8", out="int32"),
           gemm(8, 8, 8, EOJ, fmt_a="int8", fmt_b="e4m3", out="int32"),
           gemm(8, 8, 8, EOJ, fmt_a="e5m2", fmt_b="int8", out="fp32"),
           gemm(8, 8, 8, EOJ, fmt_a="int4", fmt_b="e5m2", out="fp32"),
           fp8("e4m3", "e4m3", "int8", 8, 8, 8),
           fp8("e5m2", "e4m3", "int32", 8, 8, 8),
           gemm(8, 8, 8, EOJ, fmt_a="int4", fmt_b="int4", out="fp32"),
           gemm(8, 8, 8, EOJ, fmt_a="int8", fmt_b="int4", out="e4m3"),
           gemm(8, 8, 8, EOJ, out="e5m2"),
           {"type": "gemm", "m": 8, "n": 8, "k": 8, "flags": EOJ, "out_code": 5},
           {"type": "gemm", "m": 8, "n": 8, "k": 8, "flags": EOJ, "out_code": 7},
           {"type": "gemm", "m": 8, "n": 8, "k": 8, "flags": EOJ, "shape_code": 3},
           gemm(8, 8, 9, EOJ, fmt_a="int4", fmt_b="int4", out="int32", kc=3),
           fp8("e4m3", "e5m2", "e5m2", 8, 8, 8, flags=EOJ_IRQ)]
    contexts.append({"ctx": 7, "descriptors": bad})
    out.append({"name": "decode_formats_window", "seed": 353, "contexts": contexts})
    return out


def switch_cases():
    out = []
    jobs = [gemm(64, 64, 64, EOJ),
            fp8("e4m3", "e4m3", "fp32", 64, 64, 64, data="gauss"),
            gemm(64, 64, 64, EOJ, out="int32"),
            gemm(64, 64, 64, EOJ, fmt_a="int4", fmt_b="int4"),
            fp8("e5m2", "e5m2", "e5m2", 64, 64, 64, data="gauss"),
            fp8("e4m3", "e5m2", "fp32", 64, 64, 64, data="gauss"),
            gemm(64, 64, 64, EOJ, fmt_a="int8", fmt_b="int4", out="int32"),
            fp8("e5m2", "e4m3", "e4m3", 64, 64, 64, data="gauss", shape="half"),
            gemm(64, 64, 64, EOJ, shape="quarter"),
            fp8("e4m3", "e4m3", "e5m2", 64, 64, 64, data="gauss", shape="quarter"),
            gemm(64, 64, 64, EOJ_IRQ)]
    # within one context the tile gap is reported, and the start check holds each GEMM to the
    # bound from its own conditions, because its loads wait for the previous GEMM's stores
    out.append(one("fmt_switch_one_ctx", 360, jobs, memory=FAST_MEMORY, report_tile_gap=True))
    contexts = [{"ctx": ctx, "priority": ctx, "descriptors": [dict(job, flags=EOJ_IRQ)]}
                for ctx, job in enumerate(jobs)]
    out.append({"name": "fmt_switch_ctx", "seed": 361, "contexts": contexts, "memory": FAST_MEMORY,
                "max_tile_gap": 64})
    return out


def main():
    os.makedirs(CASES, exist_ok=True)
    for case in cases():
        with open(os.path.join(CASES, case["name"] + ".json"), "w") as f:
            json.dump(case, f, indent=1)
            f.write("\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
