#!/usr/bin/env python3

import argparse
import random

import fp_ref


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=100000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = []
    for _ in range(args.count):
        a = fp_ref.random_word(rng)
        b = fp_ref.random_word(rng)
        if rng.random() < 0.1:
            b = a ^ 0x80000000
        elif rng.random() < 0.1:
            b = (a & 0xFF800000) | rng.getrandbits(23)
        lines.append(f"A {a:08x} {b:08x} {fp_ref.add(a, b):08x}")
        lines.append(f"M {a:08x} {b:08x} {fp_ref.mul(a, b):08x}")
        fmt = rng.choice([fp_ref.OUT_FP32, fp_ref.OUT_E4M3, fp_ref.OUT_E5M2])
        x = a
        if fmt != fp_ref.OUT_FP32 and rng.random() < 0.3:
            x = fp_ref.tie_word(rng, fmt)
        lines.append(f"C {fmt:x} {x:08x} {fp_ref.output(x, fmt):08x}")
    with open(args.out, "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
