#!/usr/bin/env python3
"""Expected vectors for the reference model's own tests.

Gold sequences come from py3gpp and vector kernel results from NumPy
fixed-point arithmetic. Files are written under build/ at test time.
"""

import argparse
import sys

import numpy as np


def gold(args):
    from py3gpp import nrPRBS

    rng = np.random.default_rng(args.seed)
    with open(args.out, "w") as out:
        for case in range(args.cases):
            cinit = int(rng.integers(0, 1 << 31))
            jump = int(rng.integers(0, 4000)) if case else 0
            seq = np.array(nrPRBS(cinit, 64 + jump + 64), dtype=np.uint64)
            first = sum(int(b) << k for k, b in enumerate(seq[:64]))
            after = sum(int(b) << k for k, b in enumerate(seq[64 + jump:128 + jump]))
            out.write(f"{cinit:08x} {jump:05x} {first:016x} {after:016x}\n")
            print(f"gold case {case}: c_init {cinit:#x}, jump {jump}")


def sat16(x):
    return np.clip(x, -32768, 32767)


def vrd(acc, shift):
    acc = acc.astype(np.int64)
    if shift > 0:
        acc = (acc + (1 << (shift - 1))) >> shift
    return sat16(acc)


def wrap40(x):
    x = x.astype(np.int64) & ((1 << 40) - 1)
    return np.where(x >= 1 << 39, x - (1 << 40), x)


def cmul(acc, a, b, half, conj, mode):
    n = len(a)
    out = acc.copy()
    lo = half * n // 2
    for k in range(lo, lo + n // 2, 2):
        ar, ai, br, bi = int(a[k]), int(a[k + 1]), int(b[k]), int(b[k + 1])
        if conj:
            re, im = ar * br + ai * bi, ai * br - ar * bi
        else:
            re, im = ar * br - ai * bi, ar * bi + ai * br
        if mode == "mul":
            out[k], out[k + 1] = re, im
        else:
            out[k], out[k + 1] = out[k] + re, out[k + 1] + im
    return wrap40(out)


def kernel(args):
    rng = np.random.default_rng(args.seed)
    n = args.lanes
    v = [rng.integers(-32768, 32768, n, dtype=np.int64) for _ in range(4)]
    v[0][0], v[1][1] = -32768, 32767
    flips = rng.integers(0, 1 << 16, n, dtype=np.int64)
    scalar = int(rng.integers(-32768, 32768))
    shifts = [int(rng.integers(10, 24)), int(rng.integers(1, 30))]
    a, b, c, d = v

    acc0 = wrap40(a * b)
    acc0 = wrap40(acc0 + c * d)
    acc0 = wrap40(acc0 - a * scalar)
    acc1 = np.zeros(n, dtype=np.int64)
    acc1 = cmul(acc1, a, b, 0, False, "mul")
    acc1 = cmul(acc1, c, d, 0, True, "mac")
    acc1 = cmul(acc1, a, d, 1, False, "mac")
    acc2 = wrap40(b.copy())
    acc2 = wrap40(acc2 + a * a)

    bits = np.array([(int(flips[i // 16]) >> (i % 16)) & 1 for i in range(n)])
    results = [
        vrd(acc0, shifts[0]),
        vrd(acc1, shifts[1]),
        vrd(acc2, 0),
        sat16(a + b),
        c[d & (n - 1)],
        np.where(bits == 1, sat16(-a), a),
    ]
    rmax = int(b.max())
    rargmax = int(np.argmax(b))
    saturated = int(np.any(np.abs(acc2) > 32767) or np.any(acc0 >> shifts[0] > 32767))

    def hexvec(x):
        return "".join(f"{int(e) & 0xffff:04x}" for e in reversed(list(x)))

    with open(args.out, "w") as out:
        for x in v:
            out.write(hexvec(x) + "\n")
        out.write(hexvec(flips) + "\n")
        out.write(f"{scalar & 0xffffffff:08x} {shifts[0]:02x} {shifts[1]:02x}\n")
        for x in results:
            out.write(hexvec(x) + "\n")
        out.write(f"{rmax & 0xffffffff:08x} {rargmax:08x}\n")
    print(f"kernel vectors: {n} lanes, seed {args.seed}, saturation expected {saturated}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("what", choices=["gold", "kernel"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=8)
    parser.add_argument("--lanes", type=int, default=32)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    {"gold": gold, "kernel": kernel}[args.what](args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
