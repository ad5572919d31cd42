#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

LIMIT = 2.0**-12


def words_to_float(words):
    return np.array(words, dtype=np.uint32).view(np.float32).astype(np.float64)


def read_cases(path):
    tokens = path.read_text().split()
    pos = 1
    mats = []
    for _ in range(int(tokens[0])):
        n = int(tokens[pos])
        has_retry = int(tokens[pos + 4])
        pos += 7
        words = [int(t, 16) for t in tokens[pos : pos + 2 * n * n]]
        pos += 2 * n * n
        if has_retry:
            pos += 2 * n * n
        values = words_to_float(words)
        mats.append((values[0::2] + 1j * values[1::2]).reshape(n, n))
    return mats


def read_inverses(path, mats):
    inverses = {}
    for line in path.read_text().splitlines():
        index, row, col, re, im = line.split()
        index = int(index)
        n = mats[index].shape[0]
        x = inverses.setdefault(index, np.zeros((n, n), dtype=np.complex128))
        value = words_to_float([int(re, 16), int(im, 16)])
        x[int(row), int(col)] = value[0] + 1j * value[1]
    return inverses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", type=Path, required=True)
    parser.add_argument("--inverses", type=Path, required=True)
    args = parser.parse_args()

    mats = read_cases(args.cases)
    inverses = read_inverses(args.inverses, mats)
    passed = 0
    failed = 0
    missing = [index for index in range(len(mats)) if index not in inverses]
    if missing:
        print(f"no inverse read out for matrices {missing[:10]}")
        failed += len(missing)

    print(f"{'n':>3} {'count':>5} {'max resid':>11} {'mean error':>11} {'MSE':>11}  limit 2^-12")
    for n in sorted({m.shape[0] for m in mats}):
        indices = [i for i, m in enumerate(mats) if m.shape[0] == n and i in inverses]
        if not indices:
            continue
        residuals = []
        errors = []
        for index in indices:
            g = mats[index]
            x = inverses[index]
            residuals.append(np.linalg.norm(x @ g - np.eye(n), "fro") / np.sqrt(n))
            errors.append(np.abs(x - np.linalg.inv(g)).ravel())
        errors = np.concatenate(errors)
        worst = max(residuals)
        ok = worst <= LIMIT
        passed += ok
        failed += not ok
        print(
            f"{n:>3} {len(indices):>5} {worst:>11.3e} {errors.mean():>11.3e} "
            f"{np.mean(errors**2):>11.3e}  {'met' if ok else 'MISSED'}"
        )
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
