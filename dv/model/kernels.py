#!/usr/bin/env python3
"""Kernel inputs and expected outputs

Each kernel writes the data memory image it starts from and the output it
must leave, computed in NumPy with the ISA's fixed-point arithmetic. The
descrambling sequence comes from py3gpp. The file is read by the kernel
testbench and is written under build/ when a test starts.
"""

import argparse
import sys

import numpy as np

VEC_BYTES = 64
LANES = VEC_BYTES // 2


# ISA arithmetic
def wrap16(x):
    x = np.asarray(x, dtype=np.int64) & 0xFFFF
    return np.where(x >= 0x8000, x - 0x10000, x)


def sat16(x):
    return np.clip(np.asarray(x, dtype=np.int64), -32768, 32767)


def wrap40(x):
    x = np.asarray(x, dtype=np.int64) & ((1 << 40) - 1)
    return np.where(x >= 1 << 39, x - (1 << 40), x)


def readout(acc, shift):
    acc = np.asarray(acc, dtype=np.int64)
    if shift > 0:
        acc = (acc + (1 << (shift - 1))) >> shift
    return sat16(acc)


def cmul_lanes(a, b):
    """Complex product per element of two interleaved vectors, as VCMUL."""
    ar, ai = a[0::2], a[1::2]
    br, bi = b[0::2], b[1::2]
    out = np.empty_like(a)
    out[0::2] = ar * br - ai * bi
    out[1::2] = ar * bi + ai * br
    return out


def splat_complex(re, im):
    vec = np.empty(LANES, dtype=np.int64)
    vec[0::2] = re
    vec[1::2] = im
    return vec


# Output file
class Image:
    def __init__(self):
        self.regions = []
        self.params = []

    def put(self, kind, addr, lanes):
        lanes = np.asarray(lanes, dtype=np.int64).reshape(-1)
        assert lanes.size % LANES == 0 and addr % 2 == 0
        self.regions.append((kind, addr, lanes))

    def param(self, name, value):
        self.params.append((name, value))

    def write(self, path):
        with open(path, "w") as out:
            for name, value in self.params:
                out.write(f"param {name} {value & 0xFFFFFFFF:x}\n")
            for kind, addr, lanes in self.regions:
                vectors = lanes.reshape(-1, LANES)
                out.write(f"{kind} {addr:x} {len(vectors)}\n")
                for vec in vectors:
                    out.write("".join(f"{int(v) & 0xFFFF:04x}" for v in reversed(vec)) + "\n")
            out.write("end 0 0\n")


# 32-tap complex FIR, 16 outputs a block
FIR_TAPS = 32
FIR_TABLE = 36
FIR_X = 0x1000
FIR_OUT = 0x8000
FIR_SHIFT = 15


def fir(args, image):
    rng = np.random.default_rng(args.seed)
    blocks = args.count
    taps = rng.integers(-8192, 8192, (FIR_TAPS, 2))
    samples = 16 * blocks + 64
    x = rng.integers(-8192, 8192, (samples, 2))

    # Coefficient table in load order, splatted, with four zero pads
    table = np.zeros((FIR_TABLE, LANES), dtype=np.int64)
    for i in range(FIR_TAPS):
        table[i] = splat_complex(*taps[FIR_TAPS - 1 - i])
    image.put("in", args.base, table)
    image.put("in", args.base + FIR_X, x.reshape(-1))

    # Sample n sits at index n + 31 of x
    out = np.zeros((blocks, LANES), dtype=np.int64)
    for block in range(blocks):
        first = 16 * block
        acc = np.zeros(LANES, dtype=np.int64)
        for i in range(FIR_TAPS):
            window = x[first + i:first + i + 16].reshape(-1)
            acc = wrap40(acc + cmul_lanes(window, table[i]))
        out[block] = readout(acc, FIR_SHIFT)
    image.put("out", args.base + FIR_OUT, out)
    print(f"fir: {blocks} blocks of 16 outputs, {FIR_TAPS} taps")


# 4x4 complex matrix-vector equalizer, 16 subcarriers a block
EQ_OUT = 0x9000
EQ_SHIFT = 15


def equalizer(args, image):
    rng = np.random.default_rng(args.seed)
    blocks = args.count
    data = rng.integers(-8192, 8192, (blocks * 20 + 8, LANES))
    image.put("in", args.base, data)

    out = np.zeros((blocks * 4, LANES), dtype=np.int64)
    for block in range(blocks):
        x = data[20 * block:20 * block + 4]
        h = data[20 * block + 4:20 * block + 20].reshape(4, 4, LANES)
        for row in range(4):
            acc = np.zeros(LANES, dtype=np.int64)
            for col in range(4):
                acc = wrap40(acc + cmul_lanes(h[row][col], x[col]))
            out[4 * block + row] = readout(acc, EQ_SHIFT)
    image.put("out", args.base + EQ_OUT, out)
    print(f"equalizer: {blocks} blocks of 16 subcarriers")


# Gold descrambling of soft bits, 64 a step
GOLD_OUT = 0x8000


def gold(args, image):
    from py3gpp import nrPRBS

    rng = np.random.default_rng(args.seed)
    steps = args.count
    cinit = int(rng.integers(1, 1 << 31))
    llr = rng.integers(-32768, 32768, (2 * steps + 2, LANES))
    llr[0][0] = -32768
    bits = np.array(nrPRBS(cinit, 64 * steps), dtype=np.int64).reshape(-1, LANES)
    out = np.where(bits == 1, sat16(-llr[:2 * steps]), llr[:2 * steps])
    image.param("cinit", cinit)
    image.put("in", args.base, llr)
    image.put("out", args.base + GOLD_OUT, out)
    print(f"gold: c_init {cinit:#x}, {64 * steps} soft bits")


# Radix-4 decimation-in-frequency butterflies, 16 a group
FFT_QUARTER = 0x900
FFT_W12 = 0x6000
FFT_W3 = 0x7800
FFT_OUT = 0x9000
FFT_SHIFT = 15


def neg_imag(v):
    out = v.copy()
    out[1::2] = sat16(-v[1::2])
    return out


def swap_pairs(v):
    out = v.copy()
    out[0::2], out[1::2] = v[1::2], v[0::2]
    return out


def butterfly(args, image):
    rng = np.random.default_rng(args.seed)
    groups = args.count
    span = groups + 2
    points = 4 * 16 * groups
    quarters = rng.integers(-8000, 8000, (4, span, LANES))
    for q in range(4):
        image.put("in", args.base + q * FFT_QUARTER, quarters[q])

    # Twiddles W^k, W^2k and W^3k in Q15, zero in the pad groups
    tw = np.zeros((3, span, LANES), dtype=np.int64)
    for m in range(1, 4):
        k = np.arange(16 * groups)
        angle = -2.0 * np.pi * m * k / points
        re = np.round(32767 * np.cos(angle)).astype(np.int64)
        im = np.round(32767 * np.sin(angle)).astype(np.int64)
        tw[m - 1, :groups, 0::2] = re.reshape(groups, 16)
        tw[m - 1, :groups, 1::2] = im.reshape(groups, 16)
    w12 = np.stack([tw[0], tw[1]], axis=1)
    image.put("in", args.base + FFT_W12, w12)
    image.put("in", args.base + FFT_W3, tw[2])

    out = np.zeros((groups, 4, LANES), dtype=np.int64)
    for g in range(groups):
        a, b, c, d = (quarters[q][g] for q in range(4))
        t3 = wrap16(b - d)
        u = neg_imag(swap_pairs(t3))
        t1 = wrap16(a - c)
        y1 = wrap16(t1 + u)
        y3 = wrap16(t1 - u)
        t0 = wrap16(a + c)
        t2 = wrap16(b + d)
        y2 = wrap16(t0 - t2)
        y0 = wrap16(t0 + t2)
        z1 = readout(wrap40(cmul_lanes(y1, tw[0][g])), FFT_SHIFT)
        z2 = readout(wrap40(cmul_lanes(y2, tw[1][g])), FFT_SHIFT)
        z3 = readout(wrap40(cmul_lanes(y3, tw[2][g])), FFT_SHIFT)
        out[g] = [y0, z1, z3, z2]
    image.put("out", args.base + FFT_OUT, out)
    print(f"butterfly: {groups} groups of 16, {points}-point pass")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kernel", choices=["fir", "equalizer", "gold", "butterfly"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--base", type=lambda s: int(s, 0), default=0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    image = Image()
    {"fir": fir, "equalizer": equalizer, "gold": gold, "butterfly": butterfly}[args.kernel](
        args, image)
    image.write(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
