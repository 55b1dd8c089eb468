import json
import os
import sys

import numpy as np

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

    # benchmark
    out.append(one("bench_256x256x1024", 90, [gemm(256, 256, 1024, EOJ_IRQ, trans_b=1, nb=8)],
                   memory={"read_latency": 200, "write_latency": 200, "backpressure": 0, "reorder": 1,
                           "interleave": 0},
                   util_macs=256 * 256 * 1024, max_cycles=600000))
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
