#!/usr/bin/env python3

import argparse
import random

import fp_ref

DIM = 32
LINE_BYTES = 32
WORDS_PER_LINE = LINE_BYTES // 4
HALF_LINES = 8192
VEC_LINES = DIM * 4 // LINE_BYTES
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1
OUT_INT8 = 0
OUT_INT32 = 1
OUT_FP32 = fp_ref.OUT_FP32
OUT_E4M3 = fp_ref.OUT_E4M3
OUT_E5M2 = fp_ref.OUT_E5M2
FP_FORMATS = (OUT_FP32, OUT_E4M3, OUT_E5M2)
FP_MINUS_ZERO = 0x80000000

# line regions: lane vectors, outputs that never read old contents, merged rows and partial sums
VEC_REGION = (0, 2048)
SHARED_REGION = (2048, 4096)
OUTPUT_REGION = (4096, HALF_LINES)


def wrap32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


def round_shift(product, shift):
    if shift == 0:
        return product
    return (product + (1 << (shift - 1))) // (1 << shift)


def int_value(acc, tile, bias, mult, shift):
    x = acc
    if tile["bias_en"]:
        x = wrap32(x + bias)
    if tile["scale_en"]:
        x = round_shift(x * mult, shift)
    if tile["relu"]:
        x = max(x, 0)
    if tile["clamp_en"]:
        x = min(max(x, wrap32(tile["clamp_min"])), wrap32(tile["clamp_max"]))
    if tile["fmt"] == OUT_INT8:
        return min(max(x, -128), 127)
    return min(max(x, INT32_MIN), INT32_MAX)


def fp_values(acc, tile, bias, scale):
    x = acc
    if tile["bias_en"]:
        x = fp_ref.add_row(x, bias)
    if tile["scale_en"]:
        x = fp_ref.mul_row(x, scale)
    out = []
    for w in x:
        w = int(w)
        if tile["relu"]:
            w = fp_ref.relu(w)
        if tile["clamp_en"]:
            w = fp_ref.clamp(w, tile["clamp_min"], tile["clamp_max"])
        out.append(fp_ref.output(w, tile["fmt"]))
    return out


def is_wide(tile):
    return tile["psum_out"] or tile["fmt"] in (OUT_INT32, OUT_FP32)


def row_words(memory, half, line, count):
    words = []
    for part in range((count + WORDS_PER_LINE - 1) // WORDS_PER_LINE):
        data = memory[(half, line + part)]
        for w in range(WORDS_PER_LINE):
            words.append((data >> (32 * w)) & 0xFFFFFFFF)
    return words[:count]


def tile_writes(tile, lanes, rows, memory):
    """Expected spad writes of one tile as (half, line, data), applied to memory in order."""
    writes = []
    bias, scale = lanes
    n_valid = tile["n_valid"]
    for r in range(tile["m_valid"]):
        drained = [rows[r][n] & 0xFFFFFFFF for n in range(n_valid)]
        if tile["psum_in"]:
            psum = row_words(memory, tile["psum_half"],
                             tile["psum_line"] + r * tile["psum_row_lines"], n_valid)
        else:
            psum = None
        if tile["acc_fp"]:
            acc = fp_ref.add_row(psum, drained) if psum else [int(w) for w in fp_ref.add_row(
                drained, [FP_MINUS_ZERO] * n_valid)]
        else:
            acc = [wrap32(s + (psum[n] if psum else 0)) for n, s in enumerate(drained)]
        if tile["psum_out"]:
            values = [int(v) for v in acc]
        elif tile["acc_fp"]:
            values = fp_values(acc, tile, bias[:n_valid], scale[:n_valid])
        else:
            values = []
            for n in range(n_valid):
                mult = scale[n] & 0xFFFF
                mult = mult - 0x10000 if mult & 0x8000 else mult
                shift = (scale[n] >> 16) & 0x1F
                values.append(int_value(acc[n], tile, wrap32(bias[n]), mult, shift))
        values += [0] * (DIM - n_valid)
        if tile["psum_out"]:
            half, line = tile["psum_half"], tile["psum_line"] + r * tile["psum_row_lines"]
        else:
            half, line = tile["out_half"], tile["out_line"] + r * tile["out_row_lines"]
        if is_wide(tile):
            for part in range((n_valid + WORDS_PER_LINE - 1) // WORDS_PER_LINE):
                data = 0
                for w in range(WORDS_PER_LINE):
                    data |= (values[WORDS_PER_LINE * part + w] & 0xFFFFFFFF) << (32 * w)
                writes.append((half, line + part, data))
        elif n_valid <= DIM // 2:
            # a narrow tile owns the half line at its offset, the other half keeps its bytes
            offset = tile["out_line_offset"]
            data = memory[(half, line)]
            for n in range(DIM // 2):
                data &= ~(0xFF << (8 * (offset + n)))
                data |= (values[n] & 0xFF) << (8 * (offset + n))
            writes.append((half, line, data))
        else:
            data = 0
            for n, v in enumerate(values):
                data |= (v & 0xFF) << (8 * n)
            writes.append((half, line, data))
        for half_w, line_w, data in writes[-(1 if not is_wide(tile) else
                                             (n_valid + WORDS_PER_LINE - 1) // WORDS_PER_LINE):]:
            memory[(half_w, line_w)] = data
    return writes


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.tag = 0
        self.vec_line = VEC_REGION[0]
        self.shared_line = SHARED_REGION[0]
        self.records = []
        self.memory = {}

    # spad contents

    def preset(self, half, line, data):
        """Initial contents of a line that no tile has written yet."""
        if (half, line) not in self.memory:
            self.memory[(half, line)] = data
            self.records.append(f"M {half:x} {line:x} {data:064x}")

    def preset_random(self, half, first, count, fp=False):
        for line in range(first, first + count):
            data = 0
            for w in range(WORDS_PER_LINE):
                word = fp_ref.random_word(self.rng) if fp else self.word() & 0xFFFFFFFF
                data |= word << (32 * w)
            self.preset(half, line, data)

    def shared(self, lines):
        """Lines in the region whose old contents are read by merges and partial sums."""
        if self.shared_line + lines > SHARED_REGION[1]:
            self.shared_line = SHARED_REGION[0]
        line = self.shared_line
        self.shared_line += lines
        return line

    def place_vector(self, half, words):
        if self.vec_line + VEC_LINES > VEC_REGION[1]:
            raise RuntimeError("lane vectors do not fit their region")
        line = self.vec_line
        self.vec_line += VEC_LINES
        for part in range(VEC_LINES):
            data = 0
            for w in range(WORDS_PER_LINE):
                data |= (words[WORDS_PER_LINE * part + w] & 0xFFFFFFFF) << (32 * w)
            self.memory[(half, line + part)] = data
            self.records.append(f"M {half:x} {line + part:x} {data:064x}")
        return line

    # integer values

    def word(self):
        pick = self.rng.random()
        if pick < 0.5:
            return self.rng.randint(INT32_MIN, INT32_MAX)
        if pick < 0.8:
            return self.rng.randint(-5000, 5000)
        return self.rng.choice([INT32_MIN, INT32_MAX, 0, -1, 1, 127, 128, -128, -129])

    def mult(self):
        pick = self.rng.random()
        if pick < 0.3:
            return self.rng.choice([-32768, 32767, 0, 1, -1])
        if pick < 0.6:
            return self.rng.randint(-64, 64)
        return self.rng.randint(-32768, 32767)

    def shift(self):
        if self.rng.random() < 0.3:
            return self.rng.choice([0, 1, 31])
        return self.rng.randint(0, 31)

    def scale_word(self, mult, shift):
        junk = self.rng.getrandbits(11) << 21
        return junk | (shift << 16) | (mult & 0xFFFF)

    def lanes(self, mults=None, shifts=None, biases=None):
        bias = biases or [self.word() for _ in range(DIM)]
        mults = mults or [self.mult() for _ in range(DIM)]
        shifts = shifts or [self.shift() for _ in range(DIM)]
        scale = [self.scale_word(m, s) for m, s in zip(mults, shifts)]
        return [b & 0xFFFFFFFF for b in bias], scale

    def clamp(self):
        pick = self.rng.random()
        if pick < 0.2:
            return INT32_MIN, INT32_MAX
        if pick < 0.35:
            low = self.rng.randint(-300, 300)
            return low, low - self.rng.randint(1, 50)
        if pick < 0.7:
            low = self.rng.randint(-200, 100)
            return low, low + self.rng.randint(0, 200)
        a = self.rng.randint(INT32_MIN, INT32_MAX)
        b = self.rng.randint(INT32_MIN, INT32_MAX)
        return min(a, b), max(a, b)

    # binary32 values

    def fp_scale_word(self):
        pick = self.rng.random()
        if pick < 0.1:
            return fp_ref.special_words(self.rng)
        exp = self.rng.randint(127 - 12, 127 + 12)
        return (self.rng.getrandbits(1) << 31) | (exp << 23) | self.rng.getrandbits(23)

    def fp_lanes(self):
        bias = [fp_ref.random_word(self.rng) for _ in range(DIM)]
        scale = [self.fp_scale_word() for _ in range(DIM)]
        return bias, scale

    def fp_clamp(self):
        pick = self.rng.random()
        if pick < 0.15:
            return [fp_ref.special_words(self.rng) for _ in range(2)]
        low = fp_ref.random_word(self.rng)
        high = fp_ref.random_word(self.rng)
        if pick < 0.8 and not fp_ref.is_nan(low) and not fp_ref.is_nan(high):
            if fp_ref.order_key(low) > fp_ref.order_key(high):
                low, high = high, low
        return low, high

    def fp_rows(self):
        return [[fp_ref.random_word(self.rng) for _ in range(DIM)] for _ in range(DIM)]

    # tiles

    def tile(self, **fixed):
        fmt = fixed.get("fmt", self.rng.choice([OUT_INT8, OUT_INT32]))
        acc_fp = int(fmt in FP_FORMATS)
        row_lines = (VEC_LINES if fmt in (OUT_INT32, OUT_FP32) else 1) + self.rng.choice([0, 0, 1, 3])
        if acc_fp:
            clamp_min, clamp_max = self.fp_clamp()
        else:
            clamp_min, clamp_max = self.clamp()
        tile = {
            "fmt": fmt,
            "acc_fp": acc_fp,
            "out_half": self.rng.randint(0, 1),
            "out_row_lines": row_lines,
            "out_line_offset": 0,
            "m_valid": self.rng.choice([1, 2, 15, 16, 31, 32, 32, self.rng.randint(1, 32)]),
            "n_valid": self.rng.choice([1, 2, 8, 9, 16, 17, 31, 32, 32, self.rng.randint(1, 32)]),
            "relu": self.rng.randint(0, 1),
            "clamp_en": self.rng.randint(0, 1),
            "clamp_min": clamp_min & 0xFFFFFFFF,
            "clamp_max": clamp_max & 0xFFFFFFFF,
            "bias_en": self.rng.randint(0, 1),
            "scale_en": self.rng.randint(0, 1),
            "lane_load": 1,
            "psum_in": 0,
            "psum_out": 0,
            "psum_half": 0,
            "psum_line": 0,
            "psum_row_lines": 0,
        }
        tile.update(fixed)
        if "out_line" not in fixed:
            merged = not is_wide(tile) and tile["n_valid"] <= DIM // 2
            span = 32 * tile["out_row_lines"]
            if merged:
                tile["out_line"] = self.shared(span)
            else:
                tile["out_line"] = self.rng.randint(OUTPUT_REGION[0], OUTPUT_REGION[1] - span)
        return tile

    def emit(self, tile, rows, lanes):
        if tile["lane_load"]:
            tile["bias_half"] = self.rng.randint(0, 1)
            tile["scale_half"] = self.rng.randint(0, 1)
            tile["bias_line"] = self.place_vector(tile["bias_half"], lanes[0])
            tile["scale_line"] = self.place_vector(tile["scale_half"], lanes[1])
        else:
            tile["bias_half"] = tile["scale_half"] = 0
            tile["bias_line"] = tile["scale_line"] = 0
        tile["tag"] = self.tag
        self.tag = (self.tag + 1) & 0xFF
        # old contents that the tile reads
        if not is_wide(tile) and tile["n_valid"] <= DIM // 2:
            for r in range(tile["m_valid"]):
                self.preset_random(tile["out_half"], tile["out_line"] + r * tile["out_row_lines"], 1)
        if tile["psum_in"]:
            lines = (tile["n_valid"] + WORDS_PER_LINE - 1) // WORDS_PER_LINE
            for r in range(tile["m_valid"]):
                self.preset_random(tile["psum_half"], tile["psum_line"] + r * tile["psum_row_lines"],
                                   lines, fp=tile["acc_fp"])
        fields = [
            tile["out_half"], tile["out_line"], tile["out_row_lines"], tile["m_valid"],
            tile["n_valid"], tile["fmt"], tile["relu"], tile["clamp_en"],
            tile["clamp_min"], tile["clamp_max"], tile["bias_en"],
            tile["scale_en"], tile["lane_load"], tile["bias_half"], tile["bias_line"],
            tile["scale_half"], tile["scale_line"], tile["tag"], tile["acc_fp"],
            tile["out_line_offset"], tile["psum_in"], tile["psum_out"], tile["psum_half"],
            tile["psum_line"], tile["psum_row_lines"],
        ]
        self.records.append("C " + " ".join(f"{f:x}" for f in fields))
        for row in rows:
            data = 0
            for n, v in enumerate(row):
                data |= (v & 0xFFFFFFFF) << (32 * n)
            self.records.append(f"D {data:0256x}")
        for half, line, data in tile_writes(tile, lanes, rows, self.memory):
            self.records.append(f"W {half:x} {line:x} {data:064x}")

    def random_rows(self):
        return [[self.word() for _ in range(DIM)] for _ in range(DIM)]

    def random_batch(self, tiles, merges=True, fp=False):
        lanes = None
        lanes_fp = None
        for i in range(tiles):
            fmt = self.rng.choice([OUT_INT8, OUT_INT32] + (list(FP_FORMATS) if fp else []))
            tile_fp = fmt in FP_FORMATS
            reload = i == 0 or tile_fp != lanes_fp or self.rng.random() < 0.5
            tile = self.tile(fmt=fmt, lane_load=int(reload))
            if not merges and not is_wide(tile) and tile["n_valid"] <= DIM // 2:
                tile["n_valid"] += DIM // 2
                tile["out_line"] = self.rng.randint(OUTPUT_REGION[0], OUTPUT_REGION[1] - 32 * tile["out_row_lines"])
            if tile["lane_load"]:
                lanes = self.fp_lanes() if tile_fp else self.lanes()
                lanes_fp = tile_fp
            self.emit(tile, self.fp_rows() if tile_fp else self.random_rows(), lanes)

    def fp_random_batch(self, tiles):
        lanes = None
        for i in range(tiles):
            fmt = self.rng.choice(FP_FORMATS)
            tile = self.tile(fmt=fmt, lane_load=1 if i == 0 else self.rng.randint(0, 1))
            if tile["lane_load"]:
                lanes = self.fp_lanes()
            self.emit(tile, self.fp_rows(), lanes)

    def tie_rows(self, shifts, biases):
        """Accumulators whose biased value lands exactly half way between two outputs."""
        rows = []
        for r in range(DIM):
            row = []
            for n in range(DIM):
                s = shifts[n]
                span = 1 << (31 - s)
                k = self.rng.randint(-200, 200) if r % 2 else self.rng.randint(-span, span - 1)
                k = min(max(k, -span), span - 1)
                value = k * (1 << s) + ((1 << (s - 1)) if s else 0)
                row.append(wrap32(value - biases[n]))
            rows.append(row)
        return rows

    def directed_batch(self):
        # rounding ties in both signs, every shift from 0 to 31
        shifts = [n % 32 for n in range(DIM)]
        biases = [self.rng.randint(-1000, 1000) for _ in range(DIM)]
        for fmt in (OUT_INT32, OUT_INT8):
            lanes = self.lanes(mults=[1] * DIM, shifts=shifts, biases=biases)
            tile = self.tile(fmt=fmt, bias_en=1, scale_en=1, relu=0, clamp_en=0, m_valid=32, n_valid=32)
            self.emit(tile, self.tie_rows(shifts, biases), lanes)

        # multiplier -32768 and 32767 against extreme accumulators, shifts 0, 31 and 15
        extremes = [INT32_MIN, INT32_MAX, -1, 1, 0, INT32_MIN + 1, 1 << 30, -(1 << 30)]
        for fmt in (OUT_INT32, OUT_INT8):
            for shift in (0, 31, 15):
                mults = [-32768 if n % 2 else 32767 for n in range(DIM)]
                lanes = self.lanes(mults=mults, shifts=[shift] * DIM, biases=[0] * DIM)
                rows = [[extremes[(r + n) % len(extremes)] for n in range(DIM)] for r in range(DIM)]
                tile = self.tile(fmt=fmt, bias_en=0, scale_en=1, relu=0, clamp_en=0, m_valid=32, n_valid=32)
                self.emit(tile, rows, lanes)

        # bias wrap at both ends
        lanes = self.lanes(biases=[INT32_MAX if n % 2 else INT32_MIN for n in range(DIM)])
        rows = [[self.rng.choice([INT32_MAX, INT32_MIN, 1, -1, 0]) for _ in range(DIM)] for _ in range(DIM)]
        self.emit(self.tile(fmt=OUT_INT32, bias_en=1, scale_en=0, relu=0, clamp_en=0), rows, lanes)

        # saturation at both ends of both formats, relu and clamp combinations
        for fmt in (OUT_INT8, OUT_INT32):
            for relu in (0, 1):
                for clamp_en, clamp_min, clamp_max in (
                    (0, 0, 0),
                    (1, -100, 100),
                    (1, -1000, 1000),
                    (1, 50, -50),
                    (1, -300, -200),
                    (1, 200, 300),
                    (1, INT32_MIN, INT32_MAX),
                ):
                    lanes = self.lanes()
                    rows = [[self.rng.choice([INT32_MIN, INT32_MAX, -129, -128, 127, 128, 0, -1,
                                              self.rng.randint(-400, 400)]) for _ in range(DIM)]
                            for _ in range(DIM)]
                    tile = self.tile(fmt=fmt, relu=relu, clamp_en=clamp_en, clamp_min=clamp_min & 0xFFFFFFFF,
                                     clamp_max=clamp_max & 0xFFFFFFFF, bias_en=0,
                                     scale_en=self.rng.randint(0, 1), n_valid=32)
                    self.emit(tile, rows, lanes)

        # m_valid and n_valid edges, lanes reused without a load
        lanes = self.lanes()
        first = True
        for m_valid, n_valid in ((1, 32), (32, 1), (31, 31), (32, 32), (1, 1), (16, 17)):
            for fmt in (OUT_INT8, OUT_INT32):
                tile = self.tile(fmt=fmt, m_valid=m_valid, n_valid=n_valid, lane_load=int(first))
                first = False
                self.emit(tile, self.random_rows(), lanes)

    def fp_directed_batch(self):
        specials = [
            0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000,
            0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x7F800001,
        ]
        ones = [0x3F800000] * DIM

        # specials through every format, bias and scale off, then on with specials in the lanes
        for fmt in FP_FORMATS:
            rows = [[specials[(r + n) % len(specials)] if (r + n) % 3 else fp_ref.random_word(self.rng)
                     for n in range(DIM)] for r in range(DIM)]
            tile = self.tile(fmt=fmt, bias_en=0, scale_en=0, relu=0, clamp_en=0, m_valid=32, n_valid=32)
            self.emit(tile, rows, self.fp_lanes())
            lanes = ([specials[n % len(specials)] for n in range(DIM)],
                     [specials[(n + 5) % len(specials)] for n in range(DIM)])
            tile = self.tile(fmt=fmt, bias_en=1, scale_en=1, relu=0, clamp_en=0, m_valid=32, n_valid=32)
            self.emit(tile, rows, lanes)

        # conversion ties and values that round up into saturation
        for fmt in (OUT_E4M3, OUT_E5M2):
            edge = [0x43E80000, 0x43E80001, 0x43EFFFFF, 0x43F00000, 0xC3E80000, 0xC3F00000] if fmt == OUT_E4M3 \
                else [0x47600000, 0x47700000, 0x4767FFFF, 0x47680000, 0xC7700000, 0x47800000]
            rows = []
            for r in range(DIM):
                rows.append([edge[n % len(edge)] if r % 4 == 0 else fp_ref.tie_word(self.rng, fmt)
                             for n in range(DIM)])
            tile = self.tile(fmt=fmt, bias_en=0, scale_en=0, relu=0, clamp_en=0, m_valid=32, n_valid=32)
            self.emit(tile, rows, self.fp_lanes())

        # binary32 ties in the bias add (half an ulp) and in the scale multiply (times 1.5)
        rows = [[(0x3F800000 + self.rng.randint(0, 7)) | (self.rng.getrandbits(1) << 31)
                 for _ in range(DIM)] for _ in range(DIM)]
        half_ulp = [0x33800000 if n % 2 else 0xB3800000 for n in range(DIM)]
        one_and_half = [0x3FC00000 if n % 2 else 0xBFC00000 for n in range(DIM)]
        tile = self.tile(fmt=OUT_FP32, bias_en=1, scale_en=0, relu=0, clamp_en=0, m_valid=32, n_valid=32)
        self.emit(tile, rows, (half_ulp, ones))
        tile = self.tile(fmt=OUT_FP32, bias_en=0, scale_en=1, relu=0, clamp_en=0, m_valid=32, n_valid=32)
        self.emit(tile, rows, (half_ulp, one_and_half))

        # relu and clamp with NaN, zeros of both signs and bounds in every order
        bounds = [
            (0x80000000, 0x00000000), (0x00000000, 0x80000000), (0x7FC00000, 0x42000000),
            (0xC2000000, 0xFFC00000), (0x7FC00000, 0x7FC00000), (0x42000000, 0xC2000000),
            (0xFF800000, 0x7F800000), (0x3F800000, 0x3F800000), (0x7FC00000, 0x80000000),
            (0x7FC00000, 0xC2000000), (0x80000000, 0x7FC00000),
        ]
        for relu in (0, 1):
            for low, high in bounds:
                rows = [[self.rng.choice(specials + [0x42100000, 0xC2100000, 0x3F000000, 0xBF000000])
                         for _ in range(DIM)] for _ in range(DIM)]
                fmt = self.rng.choice(FP_FORMATS)
                tile = self.tile(fmt=fmt, bias_en=0, scale_en=0, relu=relu, clamp_en=1, clamp_min=low,
                                 clamp_max=high, m_valid=32, n_valid=32)
                self.emit(tile, rows, self.fp_lanes())

    def psum_chain(self, fp, chunks, places, last_fmt, quarter=False):
        """K chunks of `places` output tiles: spill, then combine and spill, then combine."""
        n_valid = self.rng.randint(9, 16) if quarter else self.rng.choice([32, 32, 17, 25])
        m_valid = self.rng.randint(1, 16) if quarter else self.rng.choice([32, 32, 7])
        psum_row_lines = (2 if quarter else VEC_LINES) + self.rng.choice([0, 0, 2])
        spots = [(self.rng.randint(0, 1), self.shared(32 * psum_row_lines)) for _ in range(places)]
        lanes = self.fp_lanes() if fp else self.lanes()
        for chunk in range(chunks):
            for half, line in spots:
                last = chunk == chunks - 1
                fmt = last_fmt if last else (OUT_FP32 if fp else OUT_INT32)
                tile = self.tile(fmt=fmt, m_valid=m_valid, n_valid=n_valid, psum_in=int(chunk > 0),
                                 psum_out=int(not last), psum_half=half, psum_line=line,
                                 psum_row_lines=psum_row_lines, lane_load=int(chunk == 0 and half == spots[0][0]
                                                                              and line == spots[0][1]))
                rows = self.fp_rows() if fp else self.random_rows()
                self.emit(tile, rows, lanes)

    def psum_batch(self):
        for fp in (0, 1):
            formats = FP_FORMATS if fp else (OUT_INT8, OUT_INT32)
            for last_fmt in formats:
                self.psum_chain(fp, 3, 1, last_fmt)
                self.psum_chain(fp, 3, 2, last_fmt)
            self.psum_chain(fp, 2, 2, formats[0], quarter=True)
            self.psum_chain(fp, 4, 1, formats[-1], quarter=True)

    def quarter_batch(self):
        """Pairs of narrow tiles that share output lines, each owning one half of every line."""
        for fmt in (OUT_INT8, OUT_E4M3, OUT_E5M2, OUT_INT32, OUT_FP32):
            fp = fmt in FP_FORMATS
            lanes = self.fp_lanes() if fp else self.lanes()
            for pair in range(3):
                wide = fmt in (OUT_INT32, OUT_FP32)
                row_lines = (4 if wide else 1) + self.rng.choice([0, 1])
                line = self.shared(16 * row_lines + 4)
                half = self.rng.randint(0, 1)
                for side in (0, 1):
                    tile = self.tile(fmt=fmt, m_valid=self.rng.choice([16, 16, self.rng.randint(1, 16)]),
                                     n_valid=self.rng.choice([16, 16, self.rng.randint(1, 16)]),
                                     out_half=half, out_row_lines=row_lines,
                                     out_line=line + (2 * side if wide else 0),
                                     out_line_offset=0 if wide else 16 * side,
                                     lane_load=int(pair == 0 and side == 0))
                    self.emit(tile, self.fp_rows() if fp else self.random_rows(), lanes)

    def merge_hazard_batch(self):
        """Short narrow tiles on the same lines, so a merge read can meet a queued write."""
        lanes = self.lanes()
        fp_lanes = self.fp_lanes()
        line = self.shared(4)
        previous = None
        for i in range(24):
            fmt = OUT_E4M3 if i % 3 == 2 else OUT_INT8
            tile = self.tile(fmt=fmt, m_valid=self.rng.choice([1, 1, 2]), n_valid=16, out_half=0,
                             out_line=line, out_row_lines=1, out_line_offset=16 * (i % 2),
                             lane_load=int(fmt != previous))
            previous = fmt
            fp = fmt in FP_FORMATS
            self.emit(tile, self.fp_rows() if fp else self.random_rows(), fp_lanes if fp else lanes)

    def reset_psum_batch(self):
        """Partial-sum chains and merged pairs, for a reset in the middle of their traffic."""
        for fp in (0, 1):
            self.psum_chain(fp, 3, 2, OUT_E4M3 if fp else OUT_INT8)
            self.psum_chain(fp, 3, 1, OUT_FP32 if fp else OUT_INT32, quarter=True)
        self.quarter_batch()

    def rate_batch(self, fmt, tiles, reload=True, **fixed):
        lanes = None
        fp = fmt in FP_FORMATS
        line = self.shared(32) if fixed.get("n_valid", 32) <= DIM // 2 else None
        for i in range(tiles):
            extra = dict(fixed)
            if line is not None:
                extra.update(out_line=line, out_row_lines=1, out_line_offset=16 * (i % 2))
            tile = self.tile(fmt=fmt, m_valid=32, n_valid=extra.pop("n_valid", 32),
                             lane_load=1 if i == 0 or (reload and i % 2) else 0, **extra)
            if tile["lane_load"]:
                lanes = self.fp_lanes() if fp else self.lanes()
            self.emit(tile, self.fp_rows() if fp else self.random_rows(), lanes)

    def rate_psum_batch(self, tiles):
        lanes = self.lanes()
        spots = [(0, self.shared(128)), (1, self.shared(128))]
        for i in range(tiles):
            half, line = spots[i % 2]
            tile = self.tile(fmt=OUT_INT32, m_valid=32, n_valid=32, psum_in=1, psum_out=1,
                             psum_half=half, psum_line=line, psum_row_lines=VEC_LINES, lane_load=int(i == 0))
            self.emit(tile, self.random_rows(), lanes)

    def switch_batch(self, tiles, wide_tiles):
        for i in range(tiles + wide_tiles):
            fp = i % 2 == 0
            if i < tiles:
                fmt = OUT_E4M3 if fp else OUT_INT8
            else:
                fmt = OUT_FP32 if fp else OUT_INT32
            tile = self.tile(fmt=fmt, m_valid=32, n_valid=32, lane_load=1)
            lanes = self.fp_lanes() if fp else self.lanes()
            self.emit(tile, self.fp_rows() if fp else self.random_rows(), lanes)

    def batch(self, name):
        self.records.append(f"B {name}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    gen = Generator(args.seed)
    gen.batch("random")
    gen.random_batch(48)
    # tiles cut short by the reset never read old contents, so later batches stay predictable
    gen.batch("reset")
    gen.random_batch(24, merges=False, fp=True)
    gen.batch("directed")
    gen.directed_batch()
    gen.batch("fp_random")
    gen.fp_random_batch(40)
    gen.batch("fp_directed")
    gen.fp_directed_batch()
    gen.batch("psum")
    gen.psum_batch()
    gen.batch("quarter")
    gen.quarter_batch()
    gen.batch("merge_hazard")
    gen.merge_hazard_batch()
    gen.batch("rate_int8")
    gen.rate_batch(OUT_INT8, 16)
    gen.batch("rate_int32")
    gen.rate_batch(OUT_INT32, 8)
    gen.batch("rate_e4m3")
    gen.rate_batch(OUT_E4M3, 16)
    gen.batch("rate_fp32")
    gen.rate_batch(OUT_FP32, 8)
    gen.batch("rate_merge")
    gen.rate_batch(OUT_INT8, 16, reload=False, n_valid=16)
    gen.batch("rate_psum")
    gen.rate_psum_batch(8)
    gen.batch("rate_switch")
    gen.switch_batch(16, 8)
    # late, because the lines that its cut tiles would have written stay unknown
    gen.batch("reset_psum")
    gen.reset_psum_batch()
    gen.batch("recover")
    gen.random_batch(8, merges=False, fp=True)
    gen.batch("end")
    with open(args.out, "w") as f:
        f.write("\n".join(gen.records) + "\n")


if __name__ == "__main__":
    main()
