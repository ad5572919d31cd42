"""binary32 operators of the numerics chapter, built on softfloatpy."""

from fractions import Fraction
import math

import softfloatpy as sf

QNAN = 0x7FC00000
POS_INF = 0x7F800000
SIGN = 0x80000000
ONE = 0x3F800000
TWO = 0x40000000
HALF = 0x3F000000
THREE_HALVES = 0x3FC00000

_UNDERFLOW = int(sf.ExceptionFlag.UNDERFLOW)

sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
sf.set_tininess_mode(sf.TininessMode.BEFORE_ROUNDING)


def exponent(x):
    return (x >> 23) & 0xFF


def fraction(x):
    return x & 0x7FFFFF


def is_nan(x):
    return exponent(x) == 0xFF and fraction(x) != 0


def _to_sf(x):
    # subnormal inputs count as zeros of the same sign
    if exponent(x) == 0:
        x &= SIGN
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def _finish(result):
    y = int.from_bytes(result.to_bytes(), "big")
    if is_nan(y):
        return QNAN
    if exponent(y) == 0 or sf.get_exception_flags() & _UNDERFLOW:
        return y & SIGN
    return y


def _binary(function, a, b):
    sf.set_exception_flags(0)
    return _finish(function(_to_sf(a), _to_sf(b)))


def fadd(a, b):
    return _binary(sf.f32_add, a, b)


def fsub(a, b):
    return _binary(sf.f32_add, a, b ^ SIGN)


def fmul(a, b):
    return _binary(sf.f32_mul, a, b)


def mag2(real, imag):
    return fadd(fmul(real, real), fmul(imag, imag))


def cmsub(c, a, b):
    cr, ci = c & 0xFFFFFFFF, c >> 32
    ar, ai = a & 0xFFFFFFFF, a >> 32
    br, bi = b & 0xFFFFFFFF, b >> 32
    yr = fsub(cr, fsub(fmul(ar, br), fmul(ai, bi)))
    yi = fsub(ci, fadd(fmul(ar, bi), fmul(ai, br)))
    return (yi << 32) | yr


def _round_half_up(value):
    return math.floor(value + Fraction(1, 2))


def recip_seed_table():
    return [_round_half_up(Fraction(131072, 257 + 2 * i)) - 256 for i in range(128)]


def rsqrt_seed_table():
    # round(512 / sqrt(r)) half up is the largest k with (k - 1/2)^2 * r <= 512^2
    table = []
    for index in range(128):
        u, j = index >> 6, index & 0x3F
        r = Fraction(128 + 2 * j + 1, 128) * 2**u
        k = 512
        while (Fraction(2 * k - 1, 2)) ** 2 * r > 512**2:
            k -= 1
        table.append(min(max(k - 256, 0), 255))
    return table


RECIP_SEED = recip_seed_table()
RSQRT_SEED = rsqrt_seed_table()


def recip(x):
    sign = x & SIGN
    e = exponent(x)
    if is_nan(x):
        return QNAN
    if e == 0:
        return sign | POS_INF
    if e == 0xFF or e >= 253:
        return sign
    xi = ((253 - e) << 23) | (RECIP_SEED[fraction(x) >> 16] << 15)
    magnitude = x & ~SIGN
    for _ in range(2):
        correction = fsub(TWO, fmul(magnitude, xi))
        xi = fmul(xi, correction)
    return sign | xi


def rsqrt(x):
    e = exponent(x)
    if is_nan(x):
        return QNAN
    if e == 0:
        return POS_INF
    if x & SIGN:
        return QNAN
    if e == 0xFF:
        return 0
    q = e - 127
    u = q % 2
    index = (u << 6) | (fraction(x) >> 17)
    yi = ((127 - (q - u) // 2 - 1) << 23) | (RSQRT_SEED[index] << 15)
    for _ in range(2):
        t = fmul(x, yi)
        t = fmul(t, yi)
        t = fmul(HALF, t)
        t = fsub(THREE_HALVES, t)
        yi = fmul(yi, t)
    return yi
