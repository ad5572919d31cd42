#!/usr/bin/env python3
"""Measure the error of the reciprocal and reciprocal square root results the RTL produced."""

import argparse
import math
import pathlib
import re
import struct

import fp_ref as ref

# largest error in ulp of the exact result, from the exhaustive sweep of the operator reference
BOUNDS = {"recip": 1.98, "rsqrt": 2.17}

# positive reciprocal inputs from here to the largest of biased exponent 252 return zero
FLUSH_FROM = 0x7E7FFF02

MIN_INPUTS = 100000


def to_float(x):
    return struct.unpack(">f", x.to_bytes(4, "big"))[0]


def to_bits(value):
    return int.from_bytes(struct.pack(">f", value), "big")


def measure(name, path):
    """Worst error over inputs whose exact result is a positive normal number.

    The exact result is taken in double precision, which is 2^-29 ulp of binary32 or better, and
    its rounding to binary32 is the correctly rounded result.
    """
    worst_ulp = 0.0
    worst_x = 0
    worst_steps = 0
    count = 0
    flushed = []
    for line in path.read_text(encoding="ascii").splitlines():
        x, y = (int(field, 16) for field in line.split())
        e = ref.exponent(x)
        if x & ref.SIGN or e == 0 or e == 0xFF or (name == "recip" and e >= 253):
            continue
        exact = 1.0 / to_float(x) if name == "recip" else 1.0 / math.sqrt(to_float(x))
        if exact < 2.0**-126:
            continue
        count += 1
        if y & ~ref.SIGN == 0:
            flushed.append(x)
            continue
        ulp = 2.0 ** (math.frexp(exact)[1] - 24)
        error = abs(to_float(y) - exact) / ulp
        if error > worst_ulp:
            worst_ulp, worst_x = error, x
        worst_steps = max(worst_steps, abs(y - to_bits(exact)))
    return count, worst_ulp, worst_x, worst_steps, flushed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("vectors", type=pathlib.Path)
    parser.add_argument("--sweep-log", type=pathlib.Path,
                        help="simulation log of a run with +sweep, checked against the bounds")
    args = parser.parse_args()
    status = 0
    if args.sweep_log:
        sweeps = {}
        for line in args.sweep_log.read_text(encoding="ascii", errors="replace").splitlines():
            match = re.match(r"SWEEP (\w+): (\d+) inputs .* max ([0-9.]+) ulp .*, (\d+) from",
                             line)
            if match:
                sweeps[match.group(1)] = (int(match.group(2)), float(match.group(3)),
                                          int(match.group(4)))
        for name in ("recip", "rsqrt"):
            if name not in sweeps:
                print(f"FAIL {name} sweep: no result in {args.sweep_log}")
                status = 1
                continue
            count, worst, steps = sweeps[name]
            verdict = "PASS" if worst <= BOUNDS[name] else "FAIL"
            status |= verdict == "FAIL"
            print(f"{verdict} {name} sweep: {count} inputs, max {worst:.4f} ulp of the exact "
                  f"result (bound {BOUNDS[name]}), at most {steps} ulp from the correctly rounded "
                  "result")
    for name in ("recip", "rsqrt"):
        path = args.vectors / f"{name}_rtl.txt"
        if not path.exists():
            print(f"FAIL {name} error: no RTL results in {path}")
            status = 1
            continue
        count, worst_ulp, worst_x, worst_steps, flushed = measure(name, path)
        # the first step ends below 2^-126 for these, so the result is flushed
        unexpected = [x for x in flushed if name != "recip" or x < FLUSH_FROM]
        verdict = "PASS"
        if count < MIN_INPUTS or worst_ulp > BOUNDS[name] or unexpected:
            verdict = "FAIL"
            status = 1
        print(f"{verdict} {name} error: {count} inputs, max {worst_ulp:.4f} ulp of the exact "
              f"result at x = {worst_x:08x} (bound {BOUNDS[name]}), at most {worst_steps} ulp from "
              f"the correctly rounded result, {len(flushed)} flushed to zero "
              f"({len(unexpected)} outside the documented range)")
    return status


if __name__ == "__main__":
    raise SystemExit(main())
