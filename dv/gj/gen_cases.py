#!/usr/bin/env python3
import argparse
from pathlib import Path

import numpy as np

PIVOT_THRESH = np.float32(2.0**-24)
RETRY_LOAD = np.float32(2.0**-7)


def flush(values):
    values = values.astype(np.float32)
    tiny = np.abs(values) < np.finfo(np.float32).tiny
    values[tiny] = np.float32(0.0)
    return values


def hermitian_pd(rng, n, cond, scale):
    z = rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))
    q, r = np.linalg.qr(z)
    q = q * (np.diag(r) / np.abs(np.diag(r)))
    if n == 1:
        eig = np.array([1.0])
    else:
        eig = np.exp(rng.uniform(0.0, np.log(cond), n))
        eig[0], eig[-1] = 1.0, cond
    matrix = (q * (scale / eig)) @ q.conj().T
    return to_gram(matrix)


def to_gram(matrix):
    matrix = (matrix + matrix.conj().T) / 2
    re = flush(matrix.real)
    im = flush(matrix.imag)
    np.fill_diagonal(im, np.float32(0.0))
    return re, im


def rank_deficient(rng, n, antennas=16, pair=(0, 1)):
    h = rng.standard_normal((antennas, n)) + 1j * rng.standard_normal((antennas, n))
    h[:, pair[1]] = h[:, pair[0]]
    return to_gram(h.conj().T @ h / antennas)


def threshold(re):
    ref = np.max(np.diag(re)).astype(np.float32)
    ref2 = np.float32(ref * ref)
    return np.float32(PIVOT_THRESH * ref2)


def loaded(re, im):
    dmax = np.max(np.diag(re)).astype(np.float32)
    lam = np.float32(RETRY_LOAD * dmax)
    re = re.copy()
    for i in range(re.shape[0]):
        re[i, i] = np.float32(re[i, i] + lam)
    return re, im, lam


def bits(value):
    return int(np.float32(value).view(np.uint32))


class CaseFile:
    def __init__(self):
        self.entries = []

    def add(self, re, im, singular=False, retry=None, thresh=None):
        self.entries.append((re, im, singular, retry, thresh))

    def write(self, path):
        lines = [str(len(self.entries))]
        for re, im, singular, retry, thresh in self.entries:
            n = re.shape[0]
            if thresh is None:
                thresh = threshold(re)
            retry_thresh, retry_lambda = (0, 0)
            if retry is not None:
                retry_thresh = bits(threshold(retry[0]))
                retry_lambda = bits(retry[2])
            lines.append(
                f"{n} {bits(thresh):08x} {0:08x} {int(singular)} {int(retry is not None)} "
                f"{retry_thresh:08x} {retry_lambda:08x}"
            )
            blocks = [(re, im)] + ([(retry[0], retry[1])] if retry is not None else [])
            for block_re, block_im in blocks:
                for i in range(n):
                    for j in range(n):
                        lines.append(f"{bits(block_re[i, j]):08x} {bits(block_im[i, j]):08x}")
        path.write_text("\n".join(lines) + "\n")


def accuracy_set(rng, per_n):
    cases = CaseFile()
    for n in range(1, 17):
        for _ in range(per_n):
            scale = 10.0 ** rng.uniform(-2.0, 1.0)
            cases.add(*hermitian_pd(rng, n, 100.0, scale))
    return cases


def batch_set(rng, n, count, singular_at=()):
    cases = CaseFile()
    for index in range(count):
        if index in singular_at:
            re, im = rank_deficient(rng, n)
            cases.add(re, im, retry=loaded(re, im))
        else:
            cases.add(*hermitian_pd(rng, n, 100.0, 10.0 ** rng.uniform(-1.0, 1.0)))
    return cases


def singular_set(rng):
    cases = CaseFile()
    re, im = rank_deficient(rng, 4)
    cases.add(re, im, retry=(re, im, np.float32(0.0)))
    zero = np.zeros((6, 6), dtype=np.float32)
    cases.add(zero, zero.copy(), singular=True)
    re, im = rank_deficient(rng, 8)
    cases.add(re, im, retry=loaded(re, im))
    cases.add(*hermitian_pd(rng, 5, 100.0, 1.0))
    return cases


def hadamard(n):
    h = np.array([[1.0]])
    while h.shape[0] < n:
        h = np.block([[h, h], [h, -h]])
    return h


def directed_set(rng):
    # exact ties in the pivot search, exact zeros, special values
    cases = CaseFile()
    unit = np.float32(2.0**-24)
    for n in (2, 4, 8, 16):
        h = hadamard(n).astype(np.float32)
        cases.add(h, np.zeros_like(h), thresh=unit)
        cases.add(np.zeros_like(h), h.copy(), thresh=unit)
    for n in (1, 7, 16):
        p = np.eye(n, dtype=np.float32)[rng.permutation(n)]
        cases.add(p * np.float32(3.0), np.zeros_like(p), thresh=unit)
    ring = np.exp(2j * np.pi * np.outer(np.arange(4), np.arange(4)) / 4)
    cases.add(flush(ring.real), flush(ring.imag), thresh=unit)
    diag = np.diag(np.array([-2.0, 0.5, 4.0, -0.25, 1e-15, 3.0], dtype=np.float32))
    cases.add(diag, np.zeros_like(diag), thresh=np.float32(0.0))
    re, im = hermitian_pd(rng, 3, 10.0, 1.0)
    re[1, 2] = np.float32(np.nan)
    cases.add(re, im, thresh=unit)
    re, im = hermitian_pd(rng, 3, 10.0, 1.0)
    re[0, 0] = np.float32(3e38)
    re[2, 1] = np.float32(-np.inf)
    cases.add(re, im, thresh=unit)
    re, im = hermitian_pd(rng, 4, 10.0, 1.0)
    re[3, 0] = np.float32(1e-39)
    im[0, 3] = np.float32(-1e-39)
    cases.add(re, im, thresh=unit)
    # magnitude squared exactly at the threshold fails
    one = np.ones((1, 1), dtype=np.float32)
    cases.add(one * np.float32(2.0**-12), one * 0, thresh=unit, retry=(one, one * 0, unit))
    re = np.full((3, 3), np.float32(1e-20))
    eye = np.eye(3, dtype=np.float32)
    cases.add(re, np.zeros_like(re), thresh=unit, retry=(eye, eye * 0, np.float32(1.0)))
    return cases


def mixed_set(rng, count, singular_at):
    cases = CaseFile()
    for index in range(count):
        n = int(rng.integers(1, 17))
        if index in singular_at:
            n = max(n, 3)
            re, im = rank_deficient(rng, n)
            cases.add(re, im, retry=loaded(re, im))
        else:
            cases.add(*hermitian_pd(rng, n, 100.0, 10.0 ** rng.uniform(-2.0, 1.0)))
    return cases


def allowance_set(rng):
    # Identical last columns fail at the last step, identical first columns at step 1, so the
    # small matrices after a large one fail before it.
    cases = CaseFile()
    plan = [(16, "late"), (3, "early"), (4, "ok"), (6, "floor"), (3, "early"), (16, "late"),
            (2, "early"), (5, "early"), (8, "ok"), (12, "late"), (4, "early"), (3, "ok")]
    for n, kind in plan:
        if kind == "ok":
            cases.add(*hermitian_pd(rng, n, 100.0, 1.0))
        elif kind == "floor":
            zero = np.zeros((n, n), dtype=np.float32)
            cases.add(zero, zero.copy(), singular=True)
        else:
            pair = (n - 2, n - 1) if kind == "late" else (0, 1)
            re, im = rank_deficient(rng, n, pair=pair)
            cases.add(re, im, retry=loaded(re, im))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--accuracy-per-n", type=int, default=8)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    sets = {
        "accuracy": accuracy_set(np.random.default_rng(1201), args.accuracy_per_n),
        "batch8": batch_set(np.random.default_rng(1202), 8, 32),
        "batch16": batch_set(np.random.default_rng(1203), 16, 16),
        "singular": singular_set(np.random.default_rng(1204)),
        "directed": directed_set(np.random.default_rng(1207)),
        "singular_batch": batch_set(np.random.default_rng(1205), 8, 24, singular_at=(10,)),
        "mixed": mixed_set(np.random.default_rng(1206), 40, singular_at=(13, 27)),
        "allowance": allowance_set(np.random.default_rng(1208)),
    }
    for name, cases in sets.items():
        cases.write(args.out / f"{name}.txt")


if __name__ == "__main__":
    main()
