#!/usr/bin/env python3
"""Expected Gold sequence words from py3gpp for the vector unit testbench.

Usage: gold_ref.py REQUESTS OUTPUT

Each request line holds c_init and a sequence offset in hex. Each output line
repeats them and adds the 64 bits c(offset) to c(offset + 63) in hex, with
c(offset) in bit 0.
"""

import os
import sys

from py3gpp import nrPRBS


def main():
    if len(sys.argv) != 3:
        print("usage: gold_ref.py REQUESTS OUTPUT", file=sys.stderr)
        return 2
    requests = []
    with open(sys.argv[1], encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2:
                print(f"gold_ref: bad request line: {line.strip()}", file=sys.stderr)
                return 1
            requests.append((int(fields[0], 16), int(fields[1], 16)))

    longest = {}
    for c_init, offset in requests:
        longest[c_init] = max(longest.get(c_init, 0), offset + 64)

    sequences = {}
    for c_init, length in longest.items():
        print(f"gold_ref: c_init 0x{c_init:08x}, {length} bits", flush=True)
        sequences[c_init] = [int(bit) for bit in nrPRBS(c_init, length)]

    os.makedirs(os.path.dirname(os.path.abspath(sys.argv[2])), exist_ok=True)
    with open(sys.argv[2], "w", encoding="ascii") as handle:
        for c_init, offset in requests:
            bits = sequences[c_init][offset:offset + 64]
            word = sum(bit << k for k, bit in enumerate(bits))
            handle.write(f"{c_init:08x} {offset:06x} {word:016x}\n")
    print(f"gold_ref: wrote {len(requests)} words", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
