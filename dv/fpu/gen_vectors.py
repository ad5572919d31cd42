#!/usr/bin/env python3
"""Write the operator test vectors of the sq_fpu testbench into a build folder."""

import argparse
import pathlib
import random

import fp_ref as ref

SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x00000001, 0x807FFFFF, 0x00400000,  # subnormals
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0xFFC00000, 0x7F800001, 0x7FBFFFFF, 0xFFFFFFFF,  # NaNs
    0x00800000, 0x80800000, 0x00800001,  # smallest normals
    0x7F7FFFFF, 0xFF7FFFFF, 0x7F000000,  # largest
    0x3F800000, 0xBF800000, 0x3FFFFFFF, 0x3F7FFFFF, 0x40000000,
]


def normal(rng, low=1, high=254):
    return (rng.getrandbits(1) << 31) | (rng.randint(low, high) << 23) | rng.getrandbits(23)


def near(rng, x, spread=4):
    """A pattern a few ulps from x, staying finite and normal."""
    while True:
        y = (x & ~ref.SIGN) + rng.randint(-spread, spread)
        if 0x00800000 <= y <= 0x7F7FFFFF:
            return y | (x & ref.SIGN)


def with_exponent(x, e):
    return (x & 0x807FFFFF) | (e << 23)


def add_operands(rng, count):
    pairs = [(a, b) for a in SPECIALS for b in SPECIALS]
    for _ in range(count):
        kind = rng.randrange(8)
        a = normal(rng)
        if kind == 0:
            b = normal(rng)
        elif kind == 1:
            b = with_exponent(normal(rng), min(max(ref.exponent(a) + rng.randint(-8, 8), 1), 254))
        elif kind == 2:
            # near cancellation
            b = near(rng, a ^ ref.SIGN, rng.choice([0, 1, 3, 1 << 10, 1 << 22]))
        elif kind == 3:
            # exponent difference at the alignment edges
            diff = rng.choice([0, 1, 2, 3, 23, 24, 25, 26, 27, 28, 31, 32, 33, 60])
            e = rng.randint(diff + 1, 254)
            a = with_exponent(a, e)
            b = with_exponent(normal(rng), e - diff)
            if rng.getrandbits(1):
                b = (b & 0xFF800000) | rng.choice([0, 0x7FFFFF, 1, 0x400000])
        elif kind == 4:
            # overflow edge
            a = with_exponent(a, rng.randint(252, 254)) & ~ref.SIGN
            b = with_exponent(normal(rng), rng.randint(240, 254)) & ~ref.SIGN
            if rng.getrandbits(1):
                a, b = a | ref.SIGN, b | ref.SIGN
        elif kind == 5:
            # underflow edge
            a = with_exponent(a, rng.randint(1, 4))
            b = near(rng, a ^ ref.SIGN, rng.randint(0, 1 << 23)) if rng.getrandbits(1) else \
                with_exponent(normal(rng), rng.randint(1, 4))
        elif kind == 6:
            b = rng.choice(SPECIALS)
            if rng.getrandbits(1):
                a, b = b, a
        else:
            # rounding ties and carries
            a = (a & 0xFF800000) | rng.choice([0x7FFFFF, 0x7FFFFE, 0, 1])
            b = with_exponent(rng.choice([0x3F800000, 0x3F800001, 0x3FFFFFFF]),
                              max(ref.exponent(a) - rng.choice([23, 24, 25]), 1))
        pairs.append((a, b))
    return pairs


def mul_operands(rng, count):
    pairs = [(a, b) for a in SPECIALS for b in SPECIALS]
    for _ in range(count):
        kind = rng.randrange(6)
        a = normal(rng)
        b = normal(rng)
        if kind == 1:
            # product exponent near overflow
            target = rng.randint(250, 258) + 127
            ea = rng.randint(target - 254, 254)
            a, b = with_exponent(a, ea), with_exponent(b, min(max(target - ea, 1), 254))
        elif kind == 2:
            # product exponent near underflow
            target = rng.randint(-3, 3) + 127
            ea = rng.randint(1, min(target + 126, 254))
            a, b = with_exponent(a, ea), with_exponent(b, min(max(target - ea, 1), 254))
        elif kind == 3:
            b = rng.choice(SPECIALS)
            if rng.getrandbits(1):
                a, b = b, a
        elif kind == 4:
            # mantissas close to 2 or to 1, to reach the rounding carry
            a = (a & 0xFF800000) | rng.choice([0x7FFFFF, 0x7FFFFE, 0x7FFFF0, 0, 1])
            b = (b & 0xFF800000) | rng.choice([0x7FFFFF, 0x000001, 0x400000, 0x7FFFFE])
        elif kind == 5:
            a = with_exponent(a, rng.randint(100, 150))
            b = with_exponent(b, rng.randint(100, 150))
        pairs.append((a, b))
    return pairs


def small_normal(rng):
    return normal(rng, 100, 150)


def cmsub_operands(rng, count):
    triples = []
    for _ in range(count):
        kind = rng.randrange(4)
        parts = [small_normal(rng) for _ in range(6)]
        if kind == 1:
            parts = [normal(rng) for _ in range(6)]
        elif kind == 2:
            for i in rng.sample(range(6), rng.randint(1, 3)):
                parts[i] = rng.choice(SPECIALS)
        elif kind == 3:
            # c close to a*b
            ar, ai, br, bi = parts[2:]
            parts[0] = near(rng, ref.fsub(ref.fmul(ar, br), ref.fmul(ai, bi)) or 0x3F800000, 2)
            parts[1] = near(rng, ref.fadd(ref.fmul(ar, bi), ref.fmul(ai, br)) or 0x3F800000, 2)
        c = (parts[1] << 32) | parts[0]
        a = (parts[3] << 32) | parts[2]
        b = (parts[5] << 32) | parts[4]
        triples.append((c, a, b))
    return triples


def seed_boundaries():
    """Both ends of every seed interval at a few exponents."""
    values = []
    for index in range(128):
        for e in (1, 2, 126, 127, 128, 200, 252, 253, 254):
            for low in (0, 0xFFFF):
                values.append((e << 23) | (index << 16) | low)
    for index in range(128):
        u, j = index >> 6, index & 0x3F
        for e in (1, 2, 3, 126, 127, 128, 129, 253, 254):
            if (e - 127) % 2 != u:
                continue
            for low in (0, 0x1FFFF):
                values.append((e << 23) | (j << 17) | low)
    return values


def unary_operands(rng, count):
    values = list(SPECIALS) + seed_boundaries()
    values += [x | ref.SIGN for x in seed_boundaries()[::7]]
    for _ in range(count):
        values.append(normal(rng) & ~ref.SIGN if rng.randrange(4) else normal(rng))
    return values


def fpu_requests(rng, count):
    ops = ("ADD", "SUB", "MUL", "RECIP", "RSQRT", "MAG2")
    requests = []
    for _ in range(count):
        op = rng.randrange(len(ops))
        pick = rng.randrange(8)
        a = rng.choice(SPECIALS) if pick == 0 else small_normal(rng)
        b = rng.choice(SPECIALS) if pick == 1 else small_normal(rng)
        if ops[op] == "ADD":
            y = ref.fadd(a, b)
        elif ops[op] == "SUB":
            y = ref.fsub(a, b)
        elif ops[op] == "MUL":
            y = ref.fmul(a, b)
        elif ops[op] == "RECIP":
            y = ref.recip(a)
        elif ops[op] == "RSQRT":
            a &= ~ref.SIGN if pick < 6 else 0xFFFFFFFF
            y = ref.rsqrt(a)
        else:
            y = ref.mag2(a, b)
        requests.append((op, a, b, y))
    return requests


def write(path, rows):
    with open(path, "w", encoding="ascii") as handle:
        for row in rows:
            handle.write(" ".join(row) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--count", type=int, default=40000)
    parser.add_argument("--unary-count", type=int, default=125000)
    parser.add_argument("--fpu-count", type=int, default=20000)
    args = parser.parse_args()
    args.outdir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)

    def h32(x):
        return f"{x:08x}"

    pairs = add_operands(rng, args.count)
    rows = [(f"0{a:08x}{b:08x}", h32(ref.fadd(a, b))) for a, b in pairs]
    rows += [(f"1{a:08x}{b:08x}", h32(ref.fsub(a, b))) for a, b in pairs[::3]]
    write(args.outdir / "add.txt", rows)

    pairs = mul_operands(rng, args.count)
    write(args.outdir / "mul.txt", [(h32(a) + h32(b), h32(ref.fmul(a, b))) for a, b in pairs])

    triples = cmsub_operands(rng, args.count // 2)
    write(args.outdir / "cmsub.txt",
          [(f"{c:016x}{a:016x}{b:016x}", f"{ref.cmsub(c, a, b):016x}") for c, a, b in triples])

    values = unary_operands(rng, args.unary_count)
    write(args.outdir / "recip.txt", [(h32(x), h32(ref.recip(x))) for x in values])
    values = unary_operands(rng, args.unary_count)
    write(args.outdir / "rsqrt.txt", [(h32(x), h32(ref.rsqrt(x))) for x in values])

    for client in range(2):
        requests = fpu_requests(rng, args.fpu_count)
        write(args.outdir / f"fpu_client{client}.txt",
              [(str(op), h32(a), h32(b), h32(y)) for op, a, b, y in requests])


if __name__ == "__main__":
    main()
