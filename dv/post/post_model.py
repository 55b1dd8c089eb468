#!/usr/bin/env python3

import argparse
import random

DIM = 32
LINE_BYTES = 32
HALF_LINES = 8192
VEC_LINES = DIM * 4 // LINE_BYTES
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1
OUT_INT8 = 0
OUT_INT32 = 1


def wrap32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


def round_shift(product, shift):
    if shift == 0:
        return product
    return (product + (1 << (shift - 1))) // (1 << shift)


def post_value(acc, tile, bias, mult, shift):
    x = acc
    if tile["bias_en"]:
        x = wrap32(x + bias)
    if tile["scale_en"]:
        x = round_shift(x * mult, shift)
    if tile["relu"]:
        x = max(x, 0)
    if tile["clamp_en"]:
        x = min(max(x, tile["clamp_min"]), tile["clamp_max"])
    if tile["fmt"] == OUT_INT8:
        return min(max(x, -128), 127)
    return min(max(x, INT32_MIN), INT32_MAX)


def output_lines(tile, lanes, rows):
    """Expected spad writes of one tile as (half, line, data) tuples."""
    writes = []
    bias, scale = lanes
    for r in range(tile["m_valid"]):
        values = []
        for n in range(DIM):
            if n >= tile["n_valid"]:
                values.append(0)
                continue
            mult = scale[n] & 0xFFFF
            mult = mult - 0x10000 if mult & 0x8000 else mult
            shift = (scale[n] >> 16) & 0x1F
            values.append(post_value(rows[r][n], tile, wrap32(bias[n]), mult, shift))
        line = tile["out_line"] + r * tile["out_row_lines"]
        if tile["fmt"] == OUT_INT8:
            data = 0
            for n, v in enumerate(values):
                data |= (v & 0xFF) << (8 * n)
            writes.append((tile["out_half"], line, data))
        else:
            for part in range(DIM * 4 // LINE_BYTES):
                data = 0
                for w in range(8):
                    data |= (values[8 * part + w] & 0xFFFFFFFF) << (32 * w)
                writes.append((tile["out_half"], line + part, data))
    return writes


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.tag = 0
        self.vec_line = 0
        self.records = []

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

    def place_vector(self, half, words):
        line = self.vec_line
        self.vec_line += VEC_LINES
        for part in range(VEC_LINES):
            data = 0
            for w in range(8):
                data |= (words[8 * part + w] & 0xFFFFFFFF) << (32 * w)
            self.records.append(f"M {half:x} {line + part:x} {data:064x}")
        return line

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

    def tile(self, **fixed):
        fmt = fixed.get("fmt", self.rng.choice([OUT_INT8, OUT_INT32]))
        row_lines = 1 if fmt == OUT_INT8 else VEC_LINES
        row_lines += self.rng.choice([0, 0, 1, 3])
        clamp_min, clamp_max = self.clamp()
        tile = {
            "fmt": fmt,
            "out_half": self.rng.randint(0, 1),
            "out_row_lines": row_lines,
            "m_valid": self.rng.choice([1, 2, 15, 16, 31, 32, 32, self.rng.randint(1, 32)]),
            "n_valid": self.rng.choice([1, 2, 8, 9, 31, 32, 32, self.rng.randint(1, 32)]),
            "relu": self.rng.randint(0, 1),
            "clamp_en": self.rng.randint(0, 1),
            "clamp_min": clamp_min,
            "clamp_max": clamp_max,
            "bias_en": self.rng.randint(0, 1),
            "scale_en": self.rng.randint(0, 1),
            "lane_load": 1,
        }
        tile.update(fixed)
        span = 32 * tile["out_row_lines"] + VEC_LINES
        tile["out_line"] = fixed.get("out_line", self.rng.randint(4096, HALF_LINES - span))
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
        fields = [
            tile["out_half"], tile["out_line"], tile["out_row_lines"], tile["m_valid"],
            tile["n_valid"], tile["fmt"], tile["relu"], tile["clamp_en"],
            tile["clamp_min"] & 0xFFFFFFFF, tile["clamp_max"] & 0xFFFFFFFF, tile["bias_en"],
            tile["scale_en"], tile["lane_load"], tile["bias_half"], tile["bias_line"],
            tile["scale_half"], tile["scale_line"], tile["tag"],
        ]
        self.records.append("C " + " ".join(f"{f:x}" for f in fields))
        for row in rows:
            data = 0
            for n, v in enumerate(row):
                data |= (v & 0xFFFFFFFF) << (32 * n)
            self.records.append(f"D {data:0256x}")
        for half, line, data in output_lines(tile, lanes, rows):
            self.records.append(f"W {half:x} {line:x} {data:064x}")

    def random_rows(self):
        return [[self.word() for _ in range(DIM)] for _ in range(DIM)]

    def random_batch(self, tiles):
        lanes = None
        for i in range(tiles):
            tile = self.tile(lane_load=1 if i == 0 else self.rng.randint(0, 1))
            if tile["lane_load"]:
                lanes = self.lanes()
            self.emit(tile, self.random_rows(), lanes)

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

        # multiplier -32768 and 32767 against extreme accumulators, shifts 0 and 31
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
                    tile = self.tile(fmt=fmt, relu=relu, clamp_en=clamp_en, clamp_min=clamp_min,
                                     clamp_max=clamp_max, bias_en=0, scale_en=self.rng.randint(0, 1))
                    self.emit(tile, rows, lanes)

        # m_valid and n_valid edges, lanes reused without a load
        lanes = self.lanes()
        first = True
        for m_valid, n_valid in ((1, 32), (32, 1), (31, 31), (32, 32), (1, 1), (16, 17)):
            for fmt in (OUT_INT8, OUT_INT32):
                tile = self.tile(fmt=fmt, m_valid=m_valid, n_valid=n_valid, lane_load=int(first))
                first = False
                self.emit(tile, self.random_rows(), lanes)

    def rate_batch(self, fmt, tiles):
        lanes = None
        for i in range(tiles):
            tile = self.tile(fmt=fmt, m_valid=32, n_valid=32, lane_load=1 if i == 0 or i % 2 else 0)
            if tile["lane_load"]:
                lanes = self.lanes()
            self.emit(tile, self.random_rows(), lanes)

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
    gen.batch("reset")
    gen.random_batch(24)
    gen.batch("directed")
    gen.directed_batch()
    gen.batch("rate_int8")
    gen.rate_batch(OUT_INT8, 16)
    gen.batch("rate_int32")
    gen.rate_batch(OUT_INT32, 8)
    gen.batch("end")
    with open(args.out, "w") as f:
        f.write("\n".join(gen.records) + "\n")


if __name__ == "__main__":
    main()
