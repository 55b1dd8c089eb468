from collections import namedtuple

import numpy as np

LINE_BYTES = 32


# A half of the scratchpad holds half of its lines, SPAD_CONFIG[15:0] KiB x 16.
class Config(namedtuple("Config", "array_dim num_ctx num_sem spad_kib")):
    @property
    def spad_half_lines(self):
        return self.spad_kib * 1024 // LINE_BYTES // 2


CONFIGS = {"full": Config(array_dim=32, num_ctx=32, num_sem=32, spad_kib=512),
           "small": Config(array_dim=4, num_ctx=4, num_sem=4, spad_kib=32)}
FULL = CONFIGS["full"]

NUM_CTX = FULL.num_ctx
NUM_SEM = FULL.num_sem
ARRAY_DIM = FULL.array_dim
SPAD_HALF_LINES = FULL.spad_half_lines
DESC_BYTES = 128
RECORD_OFFSET = 120

# descriptor types and flags
DESC_NOP = 0
DESC_GEMM = 1
DESC_SEM_SIGNAL = 2
DESC_SEM_WAIT = 3
FLAG_END_OF_JOB = 1 << 0
FLAG_IRQ = 1 << 1
FLAG_FENCE = 1 << 2

FMT_INT8 = 0
FMT_INT4 = 1
FMT_E4M3 = 2
FMT_E5M2 = 3

OUT_INT8 = 0
OUT_INT32 = 1
OUT_FP32 = 2
OUT_E4M3 = 3
OUT_E5M2 = 4

SHAPE_FULL = 0
SHAPE_HALF = 1
SHAPE_QUARTER = 2

ST_OK = 0
ST_DECODE_ERROR = 1
ST_DMA_ERROR = 2
ST_BUDGET_ABORT = 3
ST_SW_ABORT = 4
ST_SKIPPED = 5
# an abort request of a case, not a record status: a GEMM that needs a failed quadrant is retired as
# SW_ABORT without starting a tile, so its output keeps its earlier value
QUADRANT_FAILED = "quadrant_failed"

ERR_BUDGET_OVERRUN = 1 << 0
ERR_DEADLINE = 1 << 1
ERR_DMA = 1 << 2
ERR_DECODE = 1 << 3
ERR_POWER = 1 << 4

CTX_CONTROL_ENABLE = 1 << 0
CTX_CONTROL_PERIODIC = 1 << 1
CTX_CONTROL_OVERRUN_ABORT = 1 << 2

ABORT_STATUS = (ST_BUDGET_ABORT, ST_SW_ABORT)
CAPTURED_STATUS = (ST_DECODE_ERROR, ST_DMA_ERROR, ST_BUDGET_ABORT)

MASK32 = (1 << 32) - 1
MASK40 = (1 << 40) - 1


def wrap32(x):
    """Wrap an int64 array or int to signed 32 bits."""
    if isinstance(x, np.ndarray):
        return ((x.astype(np.int64) + (1 << 31)) & MASK32) - (1 << 31)
    return ((int(x) + (1 << 31)) & MASK32) - (1 << 31)


def to_signed32(value):
    value &= MASK32
    return value - (1 << 32) if value & (1 << 31) else value


class Memory:
    """Sparse byte memory in 4 KiB pages; unwritten bytes read as zero."""

    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def copy(self):
        other = Memory()
        other.pages = {key: page.copy() for key, page in self.pages.items()}
        return other

    def _page(self, number):
        page = self.pages.get(number)
        if page is None:
            page = np.zeros(self.PAGE, dtype=np.uint8)
            self.pages[number] = page
        return page

    def write(self, addr, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8) if not isinstance(data, np.ndarray) else data
        data = data.astype(np.uint8, copy=False).ravel()
        offset = 0
        while offset < data.size:
            number, start = divmod(addr + offset, self.PAGE)
            count = min(self.PAGE - start, data.size - offset)
            self._page(number)[start:start + count] = data[offset:offset + count]
            offset += count

    def read(self, addr, length):
        out = np.zeros(length, dtype=np.uint8)
        offset = 0
        while offset < length:
            number, start = divmod(addr + offset, self.PAGE)
            count = min(self.PAGE - start, length - offset)
            page = self.pages.get(number)
            if page is not None:
                out[offset:offset + count] = page[start:start + count]
            offset += count
        return out

    def write32(self, addr, value):
        self.write(addr, (value & MASK32).to_bytes(4, "little"))

    def read32(self, addr):
        return int.from_bytes(self.read(addr, 4).tobytes(), "little")

    def read_rows(self, addr, stride, rows, row_bytes):
        out = np.zeros((rows, row_bytes), dtype=np.uint8)
        for r in range(rows):
            out[r] = self.read(addr + r * stride, row_bytes)
        return out

    def write_rows(self, addr, stride, data):
        for r in range(data.shape[0]):
            self.write(addr + r * stride, data[r])


class ByteSet:
    """Set of byte addresses kept as a page-indexed boolean map."""

    def __init__(self):
        self.pages = {}

    def add(self, addr, length):
        offset = 0
        while offset < length:
            number, start = divmod(addr + offset, Memory.PAGE)
            count = min(Memory.PAGE - start, length - offset)
            page = self.pages.setdefault(number, np.zeros(Memory.PAGE, dtype=bool))
            page[start:start + count] = True
            offset += count

    def add_rows(self, addr, stride, rows, row_bytes):
        for r in range(rows):
            self.add(addr + r * stride, row_bytes)

    def get(self, addr, length):
        out = np.zeros(length, dtype=bool)
        offset = 0
        while offset < length:
            number, start = divmod(addr + offset, Memory.PAGE)
            count = min(Memory.PAGE - start, length - offset)
            page = self.pages.get(number)
            if page is not None:
                out[offset:offset + count] = page[start:start + count]
            offset += count
        return out


# descriptor encoding

GEMM_FIELDS = (
    "fmt_a", "fmt_b", "fmt_out", "shape", "trans_a", "trans_b", "m", "n", "k", "kc", "mb", "nb",
    "relu", "bias_en", "scale_en", "clamp_en", "clamp_min", "clamp_max", "a", "a_stride", "b",
    "b_stride", "c", "c_stride", "bias", "scale",
)


def encode_descriptor(d):
    """Encode a descriptor dict into 30 words (words 30 and 31 hold the record)."""
    words = [0] * 30
    words[0] = ((d.get("type", 0) & 0xFF) | ((d.get("flags", 0) & 0xFF) << 8)
                | ((d.get("fmt_a", 0) & 3) << 16) | ((d.get("fmt_b", 0) & 3) << 20)
                | ((d.get("fmt_out", 0) & 7) << 24) | ((d.get("shape", 0) & 3) << 28)
                | ((d.get("trans_a", 0) & 1) << 30) | ((d.get("trans_b", 0) & 1) << 31))
    words[1] = (d.get("m", 0) & 0xFFFF) | ((d.get("n", 0) & 0xFFFF) << 16)
    words[2] = (d.get("k", 0) & 0xFFFF) | ((d.get("kc", 0) & 0xFFFF) << 16)
    words[3] = ((d.get("mb", 0) & 0xFF) | ((d.get("nb", 0) & 0xFF) << 8)
                | ((d.get("relu", 0) & 1) << 16) | ((d.get("bias_en", 0) & 1) << 17)
                | ((d.get("scale_en", 0) & 1) << 18) | ((d.get("clamp_en", 0) & 1) << 19))
    words[4] = d.get("clamp_min", 0) & MASK32
    words[5] = d.get("clamp_max", 0) & MASK32
    for base, name in ((6, "a"), (9, "b"), (12, "c")):
        addr = d.get(name, 0)
        words[base] = addr & MASK32
        words[base + 1] = (addr >> 32) & 0xFF
        words[base + 2] = d.get(name + "_stride", 0) & MASK32
    for base, name in ((15, "bias"), (17, "scale")):
        addr = d.get(name, 0)
        words[base] = addr & MASK32
        words[base + 1] = (addr >> 32) & 0xFF
    words[19] = d.get("sem", 0) & 0xFF
    words[20] = d.get("target", 0) & MASK32
    return words


def decode_descriptor(words):
    """Decode descriptor words read from memory into a field dict."""
    w0 = words[0]
    d = {
        "type": w0 & 0xFF,
        "flags": (w0 >> 8) & 0xFF,
        "fmt_a": (w0 >> 16) & 3,
        "fmt_b": (w0 >> 20) & 3,
        "fmt_out": (w0 >> 24) & 7,
        "shape": (w0 >> 28) & 3,
        "trans_a": (w0 >> 30) & 1,
        "trans_b": (w0 >> 31) & 1,
        "m": words[1] & 0xFFFF,
        "n": words[1] >> 16,
        "k": words[2] & 0xFFFF,
        "kc": words[2] >> 16,
        "mb": words[3] & 0xFF,
        "nb": (words[3] >> 8) & 0xFF,
        "relu": (words[3] >> 16) & 1,
        "bias_en": (words[3] >> 17) & 1,
        "scale_en": (words[3] >> 18) & 1,
        "clamp_en": (words[3] >> 19) & 1,
        "clamp_min": to_signed32(words[4]),
        "clamp_max": to_signed32(words[5]),
        "sem": words[19] & 0xFF,
        "target": words[20],
    }
    for base, name in ((6, "a"), (9, "b"), (12, "c")):
        d[name] = words[base] | ((words[base + 1] & 0xFF) << 32)
        d[name + "_stride"] = words[base + 2]
    for base, name in ((15, "bias"), (17, "scale")):
        d[name] = words[base] | ((words[base + 1] & 0xFF) << 32)
    return d


# scratchpad window rule

def out_bytes(fmt_out):
    return 4 if fmt_out in (OUT_INT32, OUT_FP32) else 1


def ceil_div(a, b):
    return -(-a // b)


def window_lines_needed(d, dim=ARRAY_DIM):
    """Lines of the lower and upper scratchpad halves that a GEMM needs."""
    tile_rows = dim if d["shape"] == SHAPE_FULL else dim // 2
    tile_cols = dim // 2 if d["shape"] == SHAPE_QUARTER else dim
    kl = ceil_div(kc_effective(d), LINE_BYTES)
    # an operand stored one row per k takes a line per k whatever the tile width
    a_strip = LINE_BYTES if d["trans_a"] else tile_rows
    b_strip = tile_cols if d["trans_b"] else LINE_BYTES
    a_half = d["mb"] * a_strip * kl
    out_half = d["mb"] * tile_rows * ceil_div(d["nb"] * tile_cols * out_bytes(d["fmt_out"]), LINE_BYTES)
    vec = ceil_div(d["nb"] * tile_cols * 4, LINE_BYTES)
    lower = 2 * a_half + 2 * out_half + 2 * vec
    if 0 < d["kc"] < d["k"]:
        lower += d["mb"] * tile_rows * vec
    upper = d["nb"] * b_strip * kl
    return lower, upper


def kc_effective(d):
    return d["k"] if d["kc"] == 0 or d["kc"] >= d["k"] else d["kc"]


def min_run_cycles(d, dim=ARRAY_DIM):
    """Fewest cycles a GEMM is the running context: one per k-step of every tile."""
    tile_rows = dim if d["shape"] == SHAPE_FULL else dim // 2
    tile_cols = dim // 2 if d["shape"] == SHAPE_QUARTER else dim
    per_step = 2 if d["fmt_a"] == FMT_INT4 and d["fmt_b"] == FMT_INT4 else 1
    chunk = kc_effective(d)
    steps = 0
    for start in range(0, d["k"], chunk):
        steps += ceil_div(min(chunk, d["k"] - start), per_step)
    return ceil_div(d["m"], tile_rows) * ceil_div(d["n"], tile_cols) * steps


INT_MODES = {(FMT_INT8, FMT_INT8), (FMT_INT8, FMT_INT4), (FMT_INT4, FMT_INT4)}
FP8_FORMATS = (FMT_E4M3, FMT_E5M2)


def is_fp8_mode(d):
    return d["fmt_a"] in FP8_FORMATS and d["fmt_b"] in FP8_FORMATS


def mode_allows(d):
    """True when the A and B formats form a mode that allows the output format."""
    if (d["fmt_a"], d["fmt_b"]) in INT_MODES:
        return d["fmt_out"] in (OUT_INT8, OUT_INT32)
    if is_fp8_mode(d):
        return d["fmt_out"] in (OUT_FP32, OUT_E4M3, OUT_E5M2)
    return False


def decode_check(d, window, config=FULL):
    """Return DECODE_ERROR when the descriptor fails a check, else None."""
    first, lines = window
    kind = d["type"]
    if kind > DESC_SEM_WAIT:
        return ST_DECODE_ERROR
    if kind in (DESC_SEM_SIGNAL, DESC_SEM_WAIT):
        return ST_DECODE_ERROR if d["sem"] >= config.num_sem else None
    if kind != DESC_GEMM:
        return None
    if 0 in (d["m"], d["n"], d["k"], d["mb"], d["nb"]):
        return ST_DECODE_ERROR
    if not mode_allows(d) or d["shape"] not in (SHAPE_FULL, SHAPE_HALF, SHAPE_QUARTER):
        return ST_DECODE_ERROR
    if 0 < d["kc"] < d["k"] and d["kc"] % 2 == 1 and (
            (d["fmt_a"] == FMT_INT4 and not d["trans_a"]) or (d["fmt_b"] == FMT_INT4 and d["trans_b"])):
        return ST_DECODE_ERROR
    lower, upper = window_lines_needed(d, config.array_dim)
    if first + lines > config.spad_half_lines or lower > lines or upper > lines:
        return ST_DECODE_ERROR
    return None


# operand access

def unpack_int4(raw, count):
    """Unpack rows of packed INT4 (low nibble first) into signed int8, count elements per row."""
    low = (raw & 0x0F).astype(np.int16)
    high = (raw >> 4).astype(np.int16)
    both = np.stack([low, high], axis=-1).reshape(raw.shape[0], -1)[:, :count]
    return np.where(both >= 8, both - 16, both).astype(np.int8)


def row_bytes(count, fmt):
    """Bytes of one stored row of count elements."""
    return ceil_div(count, 2) if fmt == FMT_INT4 else count


def read_operand(mem, addr, stride, outer, inner, fmt):
    """Rows of an operand in memory as stored: outer rows of inner elements."""
    if fmt == FMT_INT4:
        raw = mem.read_rows(addr, stride, outer, ceil_div(inner, 2))
        return unpack_int4(raw, inner)
    raw = mem.read_rows(addr, stride, outer, inner)
    return raw.view(np.int8) if fmt == FMT_INT8 else raw


def operands(mem, d):
    """A as M x K and B as K x N, in storage codes (int8 or FP8 bytes)."""
    m, n, k = d["m"], d["n"], d["k"]
    if d["trans_a"]:
        a = read_operand(mem, d["a"], d["a_stride"], k, m, d["fmt_a"]).T
    else:
        a = read_operand(mem, d["a"], d["a_stride"], m, k, d["fmt_a"])
    if d["trans_b"]:
        b = read_operand(mem, d["b"], d["b_stride"], n, k, d["fmt_b"]).T
    else:
        b = read_operand(mem, d["b"], d["b_stride"], k, n, d["fmt_b"])
    return a, b


def gemm_int(a, b):
    """Integer accumulation: int64 matrix product, then INT32 wrap."""
    return wrap32(a.astype(np.int64) @ b.astype(np.int64))


def round_shift(p, s):
    """floor((p + 2^(s-1)) / 2^s) for s > 0, p for s = 0 (arrays of int64)."""
    s = s.astype(np.int64)
    half = np.where(s > 0, np.left_shift(np.int64(1), np.maximum(s - 1, 0)), 0)
    return np.where(s > 0, np.right_shift(p + half, s), p)


def post_int(acc, d, bias, mult, shift):
    """Integer post-processing of an M x N accumulator block."""
    x = acc.astype(np.int64)
    if d["bias_en"]:
        x = wrap32(x + bias[np.newaxis, :])
    if d["scale_en"]:
        x = round_shift(x * mult[np.newaxis, :], np.broadcast_to(shift[np.newaxis, :], x.shape))
    if d["relu"]:
        x = np.maximum(x, 0)
    if d["clamp_en"]:
        x = np.minimum(np.maximum(x, d["clamp_min"]), d["clamp_max"])
    if d["fmt_out"] == OUT_INT8:
        return np.clip(x, -128, 127).astype(np.int8)
    return np.clip(x, -(1 << 31), (1 << 31) - 1).astype(np.int32)


def read_vectors(mem, d):
    n = d["n"]
    bias = np.zeros(n, dtype=np.int64)
    mult = np.ones(n, dtype=np.int64)
    shift = np.zeros(n, dtype=np.int64)
    if d["bias_en"]:
        bias = mem.read(d["bias"], 4 * n).view("<i4").astype(np.int64)
    if d["scale_en"]:
        words = mem.read(d["scale"], 4 * n).view("<u4").astype(np.int64)
        mult = ((words & 0xFFFF) ^ 0x8000) - 0x8000
        shift = (words >> 16) & 0x1F
    return bias, mult, shift


# FP8 path, bit-exact to the stated accumulation order

# exponent bits, fraction bits, bias, largest finite code, NaN code written on output
FP8_LAYOUT = {FMT_E4M3: (4, 3, 7, 0x7E, 0x7F), FMT_E5M2: (5, 2, 15, 0x7B, 0x7E)}
OUT_FP8 = {OUT_E4M3: FMT_E4M3, OUT_E5M2: FMT_E5M2}
CANONICAL_NAN = 0x7FC00000


def fp8_table(fmt):
    """Value of every FP8 code as float64, from the field definitions."""
    exp_bits, frac_bits, bias, _, _ = FP8_LAYOUT[fmt]
    values = np.zeros(256, dtype=np.float64)
    exp_max = (1 << exp_bits) - 1
    for code in range(256):
        sign = -1.0 if code & 0x80 else 1.0
        exponent = (code >> frac_bits) & exp_max
        fraction = code & ((1 << frac_bits) - 1)
        if fmt == FMT_E4M3 and exponent == exp_max and fraction == (1 << frac_bits) - 1:
            value = np.nan
        elif fmt == FMT_E5M2 and exponent == exp_max:
            value = np.inf if fraction == 0 else np.nan
        elif exponent == 0:
            value = fraction * 2.0 ** (1 - bias - frac_bits)
        else:
            value = (1 + fraction / (1 << frac_bits)) * 2.0 ** (exponent - bias)
        values[code] = sign * value
    return values


FP8_VALUES = {fmt: fp8_table(fmt) for fmt in FP8_LAYOUT}


def fp8_to_f32(codes, fmt):
    return FP8_VALUES[fmt][np.asarray(codes, dtype=np.uint8)].astype(np.float32)


def f32_to_fp8(x, fmt):
    """Round binary32 values to FP8 codes: nearest even, subnormals kept, saturation to the
    largest finite value (infinities included), NaN as the format's output NaN code."""
    exp_bits, frac_bits, bias, max_code, nan_code = FP8_LAYOUT[fmt]
    x = np.asarray(x, dtype=np.float32).astype(np.float64)
    top = FP8_VALUES[fmt][max_code]
    magnitude = np.abs(np.where(np.isnan(x), 0.0, x))
    finite = np.isfinite(magnitude)
    safe = np.where(finite & (magnitude > 0), magnitude, 1.0)
    exponent = np.floor(np.log2(safe))
    # log2 can be off by one next to a power of two
    exponent = np.where(2.0 ** exponent > safe, exponent - 1, exponent)
    exponent = np.where(2.0 ** (exponent + 1) <= safe, exponent + 1, exponent)
    quantum = 2.0 ** (np.maximum(exponent, 1 - bias) - frac_bits)
    rounded = np.rint(np.where(finite, magnitude, 0.0) / quantum) * quantum
    rounded = np.where(~finite | (rounded > top), top, rounded)
    positive = np.where(np.isnan(FP8_VALUES[fmt][:0x80]), np.inf, FP8_VALUES[fmt][:0x80])
    order = np.argsort(positive, kind="stable")
    index = np.searchsorted(positive[order], rounded)
    codes = order[np.minimum(index, order.size - 1)].astype(np.uint8)
    codes |= np.where(np.signbit(x), 0x80, 0).astype(np.uint8)
    return np.where(np.isnan(x), nan_code, codes).astype(np.uint8)


def f32_bits(x):
    bits = np.asarray(x, dtype=np.float32).view(np.uint32).copy()
    bits[np.isnan(x)] = CANONICAL_NAN
    return bits


def gemm_fp8(a_codes, b_codes, fmt_a, fmt_b, kc=0):
    """FP32 accumulation in the stated order: per chunk, even and odd k accumulate apart from +0
    with zero products skipped, the chunk sum is e + o, and chunk sums are added in order."""
    a = fp8_to_f32(a_codes, fmt_a)
    b = fp8_to_f32(b_codes, fmt_b)
    k = a.shape[1]
    chunk = k if kc == 0 or kc >= k else kc
    a_zero, b_zero = a == 0, b == 0
    a_finite, b_finite = np.isfinite(a), np.isfinite(b)
    total = None
    with np.errstate(invalid="ignore", over="ignore"):
        for start in range(0, k, chunk):
            sums = [np.zeros((a.shape[0], b.shape[1]), dtype=np.float32) for _ in range(2)]
            for j in range(start, min(start + chunk, k)):
                product = a[:, j, np.newaxis] * b[np.newaxis, j, :]
                skip = ((a_zero[:, j, np.newaxis] & b_finite[np.newaxis, j, :])
                        | (a_finite[:, j, np.newaxis] & b_zero[np.newaxis, j, :]))
                parity = (j - start) & 1
                sums[parity] = np.where(skip, sums[parity], sums[parity] + product)
            part = sums[0] + sums[1]
            total = part if total is None else total + part
    return total


def order_key(values):
    """Keys that order binary32 values with -0 below +0."""
    bits = np.asarray(values, dtype=np.float32).view(np.uint32).astype(np.int64)
    return np.where(bits & 0x80000000, 0xFFFFFFFF - bits, bits | 0x80000000)


def clamp_ordered(x, low, high):
    """Clamp with a NaN value passing and a NaN bound not applied."""
    x = np.asarray(x, dtype=np.float32)
    if not np.isnan(low):
        x = np.where(~np.isnan(x) & (order_key(x) < order_key(low)), np.float32(low), x)
    if not np.isnan(high):
        x = np.where(~np.isnan(x) & (order_key(x) > order_key(high)), np.float32(high), x)
    return x.astype(np.float32)


def post_fp(acc, d, bias, scale):
    """FP post-processing; returns FP32 bit patterns or FP8 codes."""
    x = acc.astype(np.float32)
    with np.errstate(invalid="ignore", over="ignore"):
        if d["bias_en"]:
            x = x + bias[np.newaxis, :]
        if d["scale_en"]:
            x = x * scale[np.newaxis, :]
        if d["relu"]:
            x = np.where(~np.isnan(x) & np.signbit(x), np.float32(0), x)
        if d["clamp_en"]:
            low = np.array([d["clamp_min"] & MASK32], dtype=np.uint32).view(np.float32)[0]
            high = np.array([d["clamp_max"] & MASK32], dtype=np.uint32).view(np.float32)[0]
            x = clamp_ordered(x, low, high)
    x = x.astype(np.float32)
    if d["fmt_out"] == OUT_FP32:
        return f32_bits(x)
    return f32_to_fp8(x, OUT_FP8[d["fmt_out"]])


def read_fp_vectors(mem, d):
    n = d["n"]
    bias = np.zeros(n, dtype=np.float32)
    scale = np.ones(n, dtype=np.float32)
    if d["bias_en"]:
        bias = mem.read(d["bias"], 4 * n).view("<f4").astype(np.float32)
    if d["scale_en"]:
        scale = mem.read(d["scale"], 4 * n).view("<f4").astype(np.float32)
    return bias, scale


def gemm_result(mem, d):
    """Output bytes of a GEMM as M rows of N times the output element size."""
    a, b = operands(mem, d)
    if is_fp8_mode(d):
        bias, scale = read_fp_vectors(mem, d)
        out = post_fp(gemm_fp8(a, b, d["fmt_a"], d["fmt_b"], d["kc"]), d, bias, scale)
    else:
        bias, mult, shift = read_vectors(mem, d)
        out = post_int(gemm_int(a, b), d, bias, mult, shift)
    if out_bytes(d["fmt_out"]) == 4:
        data = out.astype("<u4" if out.dtype == np.uint32 else "<i4").view(np.uint8)
    else:
        data = out.view(np.uint8)
    return data.reshape(d["m"], d["n"] * out_bytes(d["fmt_out"]))


# engine

class Context:
    def __init__(self, ctx, ring_base, ring_log2, window=(0, SPAD_HALF_LINES), control=CTX_CONTROL_ENABLE,
                 priority=0, period=0, deadline=0, budget=0, deadline_miss=False):
        self.ctx = ctx
        self.ring_base = ring_base & MASK40 & ~0x7F
        self.ring_log2 = ring_log2
        self.window = tuple(window)
        self.control = control
        self.priority = priority
        self.period = period
        self.deadline = deadline
        self.budget = budget
        self.deadline_miss = deadline_miss
        # DEADLINE_MISS of single records, by descriptor index, in place of the context's
        self.deadline_misses = {}
        self.producer = 0
        self.consumer = 0
        self.skipping = False
        self.last_status = 0
        self.job_cycles = 0
        self.jobs = 0
        # BUDGET values written by software, each in force from the descriptor index it is keyed by
        self.budget_writes = {}

    def slot_addr(self, index):
        return self.ring_base + DESC_BYTES * (index & ((1 << self.ring_log2) - 1))

    def expected_miss(self, index):
        return self.deadline_misses.get(index, self.deadline_miss)


class Engine:
    """Executes pending descriptors of every context until none can progress."""

    def __init__(self, memory, dma_errors=(), aborts=None, config=FULL, within=()):
        self.mem = memory
        self.config = config
        self.contexts = {}
        self.sems = [0] * config.num_sem
        self.irq_status = 0
        self.err_status = 0
        self.dma_errors = list(dma_errors)
        self.aborts = dict(aborts or {})
        # descriptors of jobs whose count the case shows to end below BUDGET
        self.within = set(within)
        self.writable = ByteSet()
        self.dont_care = ByteSet()
        self.either = ByteSet()
        self.before = Memory()
        self.records = []
        self.captured = []
        self.unsure_overrun = set()

    def add_context(self, context):
        self.contexts[context.ctx] = context

    def doorbell(self, ctx, producer):
        self.contexts[ctx].producer = producer & 0xFFFF

    def _dma_error(self, d, ctx):
        """True when an operand or output range meets an injected error range."""
        spans = []
        m, n, k = d["m"], d["n"], d["k"]
        a_rows, a_len = (k, m) if d["trans_a"] else (m, k)
        b_rows, b_len = (n, k) if d["trans_b"] else (k, n)
        a_len = row_bytes(a_len, d["fmt_a"])
        b_len = row_bytes(b_len, d["fmt_b"])
        spans.append((d["a"], (a_rows - 1) * d["a_stride"] + a_len))
        spans.append((d["b"], (b_rows - 1) * d["b_stride"] + b_len))
        spans.append((d["c"], (m - 1) * d["c_stride"] + n * out_bytes(d["fmt_out"])))
        if d["bias_en"]:
            spans.append((d["bias"], 4 * n))
        if d["scale_en"]:
            spans.append((d["scale"], 4 * n))
        for lo, hi in self.dma_errors:
            for start, length in spans:
                if start < hi and lo < start + length:
                    return True
        return False

    def _gemm(self, ctx, d):
        ob = out_bytes(d["fmt_out"])
        if self._dma_error(d, ctx):
            self.writable.add_rows(d["c"], d["c_stride"], d["m"], d["n"] * ob)
            self.dont_care.add_rows(d["c"], d["c_stride"], d["m"], d["n"] * ob)
            return ST_DMA_ERROR
        self.mem.write_rows(d["c"], d["c_stride"], gemm_result(self.mem, d))
        self.writable.add_rows(d["c"], d["c_stride"], d["m"], d["n"] * ob)
        return ST_OK

    def _aborted_gemm(self, d):
        """An aborted GEMM leaves each output byte either as it was or at its uninterrupted value,
        because its finished tiles may have been stored before the abort."""
        ob = out_bytes(d["fmt_out"])
        for r in range(d["m"]):
            addr = d["c"] + r * d["c_stride"]
            self.before.write(addr, self.mem.read(addr, d["n"] * ob))
        self.either.add_rows(d["c"], d["c_stride"], d["m"], d["n"] * ob)
        if not self._dma_error(d, None):
            self.mem.write_rows(d["c"], d["c_stride"], gemm_result(self.mem, d))
        self.writable.add_rows(d["c"], d["c_stride"], d["m"], d["n"] * ob)

    def _budget(self, context, index, d):
        """Abort status of a GEMM that passes its job's budget, None when it runs to the end.

        The model knows only the fewest cycles of a job, one per k-step. A GEMM is surely aborted
        when the k-steps of every tile but its last pass BUDGET, since an overrun lets a started
        last tile finish. A job whose k-steps stay within BUDGET is taken to finish within it, and
        its effect on ERR_STATUS[0] is left unknown unless the case names the job as charged below
        BUDGET, which the discipline model then checks from the trace. The count begins when the
        job's first tile starts, so the budget of a job that is one GEMM of one tile passes only
        after its last tile has started."""
        if not context.budget or (context.ctx, index) in self.aborts:
            return None
        steps = min_run_cycles(d, self.config.array_dim)
        before_last = steps - ceil_div(kc_effective(d), 2 if d["fmt_a"] == d["fmt_b"] == FMT_INT4 else 1)
        earlier = context.job_cycles
        context.job_cycles += steps
        within = (context.ctx, index) in self.within
        if within and context.job_cycles > context.budget:
            raise ValueError(f"ctx {context.ctx} descriptor {index}: named within its budget, but the k-steps "
                             f"of its job alone pass it")
        if context.job_cycles <= context.budget:
            if not within:
                self.unsure_overrun.add(context.ctx)
            return None
        self.err_status |= ERR_BUDGET_OVERRUN
        if not context.control & CTX_CONTROL_OVERRUN_ABORT:
            return None
        if earlier == 0 and before_last == 0:
            return None
        if earlier > 0:
            raise ValueError(f"ctx {context.ctx} descriptor {index}: the budget may pass in an earlier "
                             f"descriptor of the job, so the case must name the aborted descriptor")
        if before_last <= context.budget:
            raise ValueError(f"ctx {context.ctx} descriptor {index}: the budget may pass after the last tile "
                             f"has started, so the outcome is not known")
        return ST_BUDGET_ABORT

    def _step(self, context):
        """Retire the head descriptor of a context; False when it cannot progress."""
        index = context.consumer
        slot = context.slot_addr(index)
        words = [self.mem.read32(slot + 4 * w) for w in range(30)]
        d = decode_descriptor(words)
        flags = d["flags"]
        if index in context.budget_writes:
            context.budget = context.budget_writes[index]
        if context.skipping and self.aborts.get((context.ctx, index)) == ST_SW_ABORT:
            # an ABORT of a job that has already failed retires its next descriptor as SW_ABORT,
            # which is never executed
            status = ST_SW_ABORT
        elif context.skipping:
            status = ST_SKIPPED
        else:
            status = decode_check(d, context.window, self.config)
            wanted = self.aborts.get((context.ctx, index))
            if wanted == QUADRANT_FAILED and status is None:
                status = ST_SW_ABORT
            elif wanted is not None and status is None:
                if d["type"] == DESC_GEMM:
                    self._aborted_gemm(d)
                    # An aborted GEMM is charged from its first tile to its retirement, which the model
                    # cannot time, so its overrun is known only when the case shows the count.
                    if wanted == ST_SW_ABORT and context.budget and (context.ctx, index) not in self.within:
                        self.unsure_overrun.add(context.ctx)
                status = wanted
                if wanted == ST_BUDGET_ABORT:
                    self.err_status |= ERR_BUDGET_OVERRUN
            elif status is None and d["type"] == DESC_GEMM and self._budget(context, index, d) is not None:
                self._aborted_gemm(d)
                status = ST_BUDGET_ABORT
            elif status is None:
                if d["type"] == DESC_GEMM:
                    status = self._gemm(context, d)
                elif d["type"] == DESC_SEM_SIGNAL:
                    self.sems[d["sem"]] = (self.sems[d["sem"]] + 1) & MASK32
                    status = ST_OK
                elif d["type"] == DESC_SEM_WAIT:
                    if ((self.sems[d["sem"]] - d["target"]) & MASK32) >= (1 << 31):
                        return False
                    status = ST_OK
                else:
                    status = ST_OK
            if status == ST_DECODE_ERROR:
                self.err_status |= ERR_DECODE
            elif status == ST_DMA_ERROR:
                self.err_status |= ERR_DMA
            if status in CAPTURED_STATUS:
                self.captured.append((context.ctx, index, status))
            if status != ST_OK:
                context.skipping = True
        # a skipped or aborted signal still adds one, so no waiter is left blocked
        if status in (ST_SKIPPED, ST_SW_ABORT) and d["type"] == DESC_SEM_SIGNAL and d["sem"] < self.config.num_sem:
            self.sems[d["sem"]] = (self.sems[d["sem"]] + 1) & MASK32
        if flags & FLAG_END_OF_JOB:
            context.skipping = False
            context.job_cycles = 0
            context.jobs = (context.jobs + 1) & MASK32
        # a context whose deadlines depend on the engine's speed leaves DEADLINE_MISS to the discipline model
        miss = 1 if context.expected_miss(index) is True else 0
        record = status | (miss << 8) | ((index & 0xFFFF) << 16)
        self.mem.write32(slot + RECORD_OFFSET, record)
        self.writable.add(slot + RECORD_OFFSET, 8)
        self.records.append((context.ctx, index, record))
        context.consumer = (index + 1) & 0xFFFF
        context.last_status = status
        if flags & FLAG_IRQ:
            self.irq_status |= 1 << context.ctx
        return True

    def run(self):
        progress = True
        while progress:
            progress = False
            for context in self.contexts.values():
                if not context.control & CTX_CONTROL_ENABLE:
                    continue
                while context.consumer != context.producer and self._step(context):
                    progress = True
