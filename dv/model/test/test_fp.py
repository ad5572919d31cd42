import argparse
import decimal
import random
import sys
from fractions import Fraction
from pathlib import Path

import softfloatpy as sf

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import sq_model_lib  # noqa: E402

QNAN = 0x7FC00000
SIGN = 0x80000000


def is_nan(x):
    return (x & 0x7F800000) == 0x7F800000 and (x & 0x7FFFFF) != 0


def flush(x):
    return x & SIGN if (x & 0x7F800000) == 0 else x


def to_sf(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def spec_op(function, a, b):
    a, b = flush(a), flush(b)
    if is_nan(a) or is_nan(b):
        return QNAN
    sf.set_exception_flags(0)
    result = from_sf(function(to_sf(a), to_sf(b)))
    if is_nan(result):
        return QNAN
    # tininess before rounding: underflow raised, or an exact subnormal
    if sf.test_exception_flags(sf.ExceptionFlag.UNDERFLOW) or (result & 0x7F800000) == 0:
        return result & SIGN
    return result


def spec_add(a, b):
    return spec_op(sf.f32_add, a, b)


def spec_sub(a, b):
    return spec_add(a, b ^ SIGN)


def spec_mul(a, b):
    return spec_op(sf.f32_mul, a, b)


def recip_table():
    return [(2 * 131072 + (257 + 2 * i)) // (2 * (257 + 2 * i)) - 256 for i in range(128)]


def rsqrt_table():
    decimal.getcontext().prec = 60
    table = []
    for index in range(128):
        u, j = index >> 6, index & 63
        r = decimal.Decimal(129 + 2 * j) / 128 * (2 ** u)
        value = int((decimal.Decimal(512) / r.sqrt() + decimal.Decimal("0.5")).to_integral_value(
            rounding=decimal.ROUND_FLOOR)) - 256
        table.append(min(max(value, 0), 255))
    return table


RECIP_SEED = recip_table()
RSQRT_SEED = rsqrt_table()


def spec_recip(x):
    x = flush(x)
    if is_nan(x):
        return QNAN
    sign, magnitude = x & SIGN, x & 0x7FFFFFFF
    if magnitude == 0:
        return sign | 0x7F800000
    if magnitude == 0x7F800000:
        return sign
    exponent = magnitude >> 23
    if exponent >= 253:
        return sign
    estimate = ((253 - exponent) << 23) | (RECIP_SEED[(magnitude >> 16) & 127] << 15)
    for _ in range(2):
        error = spec_sub(0x40000000, spec_mul(magnitude, estimate))
        estimate = spec_mul(estimate, error)
    return estimate | sign if not is_nan(estimate) else QNAN


def spec_rsqrt(x):
    x = flush(x)
    if is_nan(x):
        return QNAN
    if x & 0x7FFFFFFF == 0:
        return 0x7F800000
    if x & SIGN:
        return QNAN
    if x == 0x7F800000:
        return 0
    q = (x >> 23) - 127
    u = q % 2
    index = (u << 6) | ((x >> 17) & 63)
    exponent = -((q - u) // 2) - 1
    estimate = ((exponent + 127) << 23) | (RSQRT_SEED[index] << 15)
    for _ in range(2):
        t = spec_mul(x, estimate)
        t = spec_mul(t, estimate)
        t = spec_mul(0x3F000000, t)
        t = spec_sub(0x3FC00000, t)
        estimate = spec_mul(estimate, t)
    return estimate


def spec_fix2f(value, frac_bits):
    if value == 0:
        return 0
    sf.set_exception_flags(0)
    converted = from_sf(sf.i64_to_f32(sf.Int64.from_bytes(value.to_bytes(8, "big", signed=True))))
    scale = (127 - frac_bits) << 23
    return spec_mul(converted, scale)


def spec_f2fix(x, shift):
    x = flush(x)
    if is_nan(x) or x & 0x7FFFFFFF == 0:
        return 0
    if x & 0x7FFFFFFF == 0x7F800000:
        return -32768 if x & SIGN else 32767
    exponent = (x >> 23) & 0xFF
    mantissa = (x & 0x7FFFFF) | 0x800000
    value = Fraction(mantissa) * Fraction(2) ** (exponent - 150 + shift)
    if x & SIGN:
        value = -value
    rounded = (value + Fraction(1, 2)).__floor__()
    return max(-32768, min(32767, rounded))


def special_values():
    values = [0, SIGN, 0x7F800000, 0xFF800000, QNAN, 0x7F800001, 0xFFFFFFFF, 0x00000001, 0x807FFFFF,
              0x00800000, 0x80800000, 0x00800001, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000,
              0x40000000, 0x3F7FFFFF, 0x34000000, 0x33800000, 0x00FFFFFF, 0x1F800000, 0x20000000,
              0x5F800000, 0x60000000, 0x7E800000, 0x7E7FFFFF, 0x7E800001]
    return values


def random_operands(rng, count):
    pairs = []
    for _ in range(count):
        kind = rng.randrange(6)
        a = rng.getrandbits(32)
        if kind == 0:
            b = rng.getrandbits(32)
        elif kind == 1:
            # close exponents, for cancellation
            b = (a & 0xFF800000) ^ (rng.getrandbits(1) << 31) | rng.getrandbits(23)
            b = (b + (rng.randrange(5) - 2 << 23)) & 0xFFFFFFFF
        elif kind == 2:
            # products near the tininess boundary
            ea = rng.randrange(1, 254)
            eb = max(1, min(254, 127 - 126 + 127 - ea + rng.randrange(-3, 4)))
            a = (a & 0x807FFFFF) | (ea << 23)
            b = (rng.getrandbits(32) & 0x807FFFFF) | (eb << 23)
        elif kind == 3:
            # sums near the tininess boundary
            a = (a & 0x807FFFFF) | (rng.randrange(1, 4) << 23)
            b = (rng.getrandbits(32) & 0x807FFFFF) | (rng.randrange(1, 4) << 23)
        elif kind == 4:
            # products and sums near overflow
            a = (a & 0x807FFFFF) | (rng.randrange(190, 255) << 23)
            b = (rng.getrandbits(32) & 0x807FFFFF) | (rng.randrange(60, 255) << 23)
        else:
            b = rng.choice(special_values())
        if rng.getrandbits(1):
            a, b = b, a
        pairs.append((a & 0xFFFFFFFF, b & 0xFFFFFFFF))
    for a in special_values():
        for b in special_values():
            pairs.append((a, b))
    return pairs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=40000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    lib = sq_model_lib.load()
    rng = random.Random(args.seed)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.BEFORE_ROUNDING)

    passed = failed = 0
    shown = 0

    def compare(name, operands, expected, got):
        nonlocal passed, failed, shown
        if expected == got:
            passed += 1
            return
        failed += 1
        if shown < 20:
            shown += 1
            text = " ".join(f"{x:#010x}" if isinstance(x, int) and x >= 0 else str(x) for x in operands)
            print(f"FAIL {name}({text}) expected {expected:#x} got {got:#x}")

    # seed tables
    for index in range(128):
        compare("recip_seed", (index,), RECIP_SEED[index], lib.sq_recip_seed(index))
        compare("rsqrt_seed", (index,), RSQRT_SEED[index], lib.sq_rsqrt_seed(index))

    # add, sub, mul
    for a, b in random_operands(rng, args.count):
        compare("fadd", (a, b), spec_add(a, b), lib.sq_fadd(a, b))
        compare("fsub", (a, b), spec_sub(a, b), lib.sq_fsub(a, b))
        compare("fmul", (a, b), spec_mul(a, b), lib.sq_fmul(a, b))

    # recip and rsqrt
    operands = special_values() + [rng.getrandbits(32) for _ in range(args.count // 4)]
    operands += [(rng.getrandbits(1) << 31) | (e << 23) | rng.getrandbits(23)
                 for e in (1, 2, 250, 251, 252, 253, 254) for _ in range(50)]
    operands += [(e << 23) | (rng.randrange(128) << 16) for e in range(1, 255)]
    for x in operands:
        compare("recip", (x,), spec_recip(x), lib.sq_recip(x))
        compare("rsqrt", (x,), spec_rsqrt(x), lib.sq_rsqrt(x))

    # conversions
    for _ in range(args.count // 4):
        bits = rng.randrange(1, 49)
        value = rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1))
        frac_bits = rng.randrange(0, 61)
        compare("fix2f", (value, frac_bits), spec_fix2f(value, frac_bits), lib.sq_fix2f(value, frac_bits))
    for x in special_values() + [rng.getrandbits(32) for _ in range(args.count // 4)]:
        for shift in (rng.randrange(-200, 200), rng.randrange(-10, 40), 15, 27):
            expected = spec_f2fix(x, shift)
            got = lib.sq_f2fix(x, shift)
            compare("f2fix", (x, shift), expected & 0xFFFF, got & 0xFFFF)

    # fixed-point rounding
    for _ in range(args.count // 4):
        value = rng.randrange(-(1 << 47), 1 << 47) >> rng.randrange(0, 47)
        shift = rng.randrange(-20, 64)
        if shift >= 48:
            expected = 0
        elif shift >= 0:
            expected = (value + ((1 << shift) >> 1)) >> shift
        else:
            expected = value << -shift
        expected = max(-32768, min(32767, expected))
        compare("round_sat16", (value, shift), expected & 0xFFFF, lib.sq_round_sat16(value, shift) & 0xFFFF)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
