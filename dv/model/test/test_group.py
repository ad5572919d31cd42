import argparse
import sys
from pathlib import Path

import numpy as np
import softfloatpy as sf

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import sq_model_lib as sq  # noqa: E402
import test_fp as fp  # noqa: E402
import test_gj  # noqa: E402
from test_numerics import controlled, rayleigh  # noqa: E402

SINR_MAX = 0x49800000
add, sub, mul = fp.spec_add, fp.spec_sub, fp.spec_mul


def le(a, b):
    a, b = fp.flush(a), fp.flush(b)
    if fp.is_nan(a) or fp.is_nan(b):
        return False
    return sf.f32_le(fp.to_sf(a), fp.to_sf(b))


def largest(values):
    best = values[0]
    for value in values[1:]:
        if not le(value, best):
            best = value
    return best


def mag2(re, im):
    return add(mul(re, re), mul(im, im))


def round_half_up(value, shift):
    if shift >= 48:
        result = 0
    elif shift > 0:
        result = (value + (1 << (shift - 1))) >> shift
    else:
        result = value << -shift
    return max(-32768, min(32767, result))


def spec_group(h_int, sigma2, mode, regs):
    """Second rendering of one uplink group: returns W (L x N complex), flags, lambda, mask, shifts, sinr."""
    slot_len, pivot_thresh, retry_load, mmse_floor, ref_floor = regs
    antennas, n = h_int.shape
    h = [[(int(h_int[a, l].real), int(h_int[a, l].imag)) for l in range(n)] for a in range(antennas)]
    sigma2 = fp.flush(sigma2)

    gram = [[(0, 0)] * n for _ in range(n)]
    for i in range(n):
        for j in range(i, n):
            acc_re = sum(h[a][i][0] * h[a][j][0] + h[a][i][1] * h[a][j][1] for a in range(antennas))
            acc_im = sum(h[a][i][0] * h[a][j][1] - h[a][i][1] * h[a][j][0] for a in range(antennas))
            re = fp.spec_fix2f(acc_re, 30)
            im = 0 if i == j else fp.spec_fix2f(acc_im, 30)
            gram[i][j] = (re, im)
            gram[j][i] = (re, im ^ 0x80000000) if i != j else (re, im)

    dmax = largest([gram[i][i][0] for i in range(n)])
    lambda0 = sigma2 if mode == 0 else 0
    flags, singular, inverse = 0, False, None
    for attempt in range(2):
        lam = lambda0 if attempt == 0 else add(lambda0, mul(retry_load, dmax))
        if attempt:
            flags |= sq.FLAG_RETRIED
        loaded = np.zeros((n, n, 2), dtype=np.uint32)
        for i in range(n):
            for j in range(n):
                loaded[i, j] = gram[i][j]
            loaded[i, i, 0] = add(gram[i][i][0], lam)
        ref = largest([int(loaded[i, i, 0]) for i in range(n)])
        thresh = mul(pivot_thresh, mul(ref, ref))
        if le(ref, ref_floor):
            flags |= sq.FLAG_REF_FLOOR | sq.FLAG_SINGULAR
            singular = True
            break
        failed, inverse = test_gj.python_gj(loaded.view(np.complex64).reshape(n, n), thresh)
        if not failed:
            break
    else:
        flags |= sq.FLAG_SINGULAR
        singular = True

    mask, sinrs, out_shift, rows, filter_shift = 0, [], [], [], []
    for k in range(n):
        d, sinr, g = 0, 0, 0
        b = [(0, 0)] * n
        if not singular:
            words = inverse.view(np.uint32).reshape(n, n, 2)
            b = [(int(words[k, j, 0]), int(words[k, j, 1])) for j in range(n)]
            partial = [0, 0, 0, 0]
            for j in range(n):
                partial[j % 4] = add(partial[j % 4], mag2(*b[j]))
            s = add(add(partial[0], partial[1]), add(partial[2], partial[3]))
            bkk = b[k][0]
            mu = sub(0x3F800000, mul(lam, bkk))
            t1 = sub(bkk, mul(lam, s))
            den = add(mul(sigma2, t1), mul(mul(lam, lam), sub(s, mul(bkk, bkk))))
            if fp.is_nan(mu) or le(mu, mmse_floor):
                flags |= sq.FLAG_LAYER_FLOOR
                mask |= 1 << k
            else:
                d = fp.spec_recip(mu)
                if fp.is_nan(den) or le(den, 0):
                    sinr = SINR_MAX
                    flags |= sq.FLAG_SINR_SAT
                else:
                    sinr = mul(mul(mu, mu), fp.spec_recip(den))
                    if fp.is_nan(sinr) or not le(sinr, SINR_MAX):
                        sinr = SINR_MAX
                        flags |= sq.FLAG_SINR_SAT
            v = mul(mul(d, d), t1)
            ev = (v >> 23) & 0xFF
            if v >> 31 == 0 and 0 < ev < 255:
                g = -(((ev - 127) // 2) + 1)
        scaled = [(mul(re, d), mul(im, d)) if not singular else (0, 0) for re, im in b]
        emax = max(max((re >> 23) & 0xFF, (im >> 23) & 0xFF) for re, im in scaled)
        e = 0 if emax == 0 else 126 - emax
        rows.append([(fp.spec_f2fix(re, e + 15), fp.spec_f2fix(im, e + 15)) for re, im in scaled])
        filter_shift.append(min(63, max(-16, 15 + e - g)))
        out_shift.append(18 + g)
        sinrs.append(sinr)

    w = np.zeros((n, antennas), dtype=complex)
    for k in range(n):
        for a in range(antennas):
            acc_re = sum(rows[k][l][0] * h[a][l][0] + rows[k][l][1] * h[a][l][1] for l in range(n))
            acc_im = sum(rows[k][l][1] * h[a][l][0] - rows[k][l][0] * h[a][l][1] for l in range(n))
            w[k, a] = round_half_up(acc_re, filter_shift[k]) + 1j * round_half_up(acc_im, filter_shift[k])
    return w, flags, lam, mask, out_shift, sinrs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--groups", type=int, default=40)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    lib = sq.load()
    rng = np.random.default_rng(args.seed)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.BEFORE_ROUNDING)
    passed = failed = 0

    scenarios = []
    for index in range(args.groups):
        antennas = int(rng.choice([8, 16, 32, 64]))
        layers = int(rng.integers(1, min(antennas, 8) + 1))
        mode = int(rng.integers(0, 2))
        rms = 2.0 ** rng.uniform(-11, -1.5)
        h = rayleigh(rng, antennas, layers, rms) if index % 3 else controlled(rng, antennas, layers, rms, 100)
        sigma2 = rms ** 2 * 10 ** rng.uniform(-4, 0)
        scenarios.append((f"random {antennas}x{layers} mode {mode}", h, sq.f32_bits(sigma2), mode, sq.REGS_RESET))

    # flag paths
    h = rayleigh(rng, 16, 4, 2 ** -5)
    h[:, 3] = h[:, 1]
    scenarios.append(("identical columns ZF", h, 0, 1, sq.REGS_RESET))
    scenarios.append(("identical columns ZF no retry load", h, 0, 1,
                      sq.REGS_RESET[:2] + (0,) + sq.REGS_RESET[3:]))
    scenarios.append(("all zero ZF", np.zeros((16, 4)), 0, 1, sq.REGS_RESET))
    scenarios.append(("all zero MMSE", np.zeros((16, 4)), sq.f32_bits(1e-4), 0, sq.REGS_RESET))
    scenarios.append(("MMSE sigma2 0", rayleigh(rng, 32, 8, 2 ** -6), 0, 0, sq.REGS_RESET))
    scenarios.append(("MMSE high floor", rayleigh(rng, 32, 8, 2 ** -9), sq.f32_bits(2 ** -13), 0,
                      sq.REGS_RESET[:3] + (0x3F000000,) + sq.REGS_RESET[4:]))
    scenarios.append(("full scale", np.full((8, 2), 32767 - 32768j), sq.f32_bits(0.5), 0, sq.REGS_RESET))

    for name, h, sigma2, mode, regs in scenarios:
        w_model, group, _ = sq.ul_filter(lib, h, sigma2, mode, regs)
        layers = h.shape[1]
        w, flags, lam, mask, out_shift, sinrs = spec_group(h, sigma2, mode, regs)
        same = (np.array_equal(w, w_model) and flags == group.flags and lam == group.lambda_
                and mask == group.floor_mask and out_shift == list(group.out_shift[:layers])
                and sinrs == list(group.sinr[:layers]))
        if same:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {name}: model flags {group.flags:#x} rendering {flags:#x}, "
                  f"W equal {np.array_equal(w, w_model)}, shifts {list(group.out_shift[:layers])} {out_shift}")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
