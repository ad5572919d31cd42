import argparse
import ctypes
import sys
from pathlib import Path

import numpy as np
import softfloatpy as sf

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import sq_model_lib as sq  # noqa: E402
import test_fp as fp  # noqa: E402
import test_gj  # noqa: E402
from test_group import largest, le, mag2, round_half_up  # noqa: E402
from test_numerics import Checker, controlled, rayleigh  # noqa: E402

add, mul = fp.spec_add, fp.spec_mul
LEAKAGE_LIMIT_DB = -40.0
RZF_ERROR_LIMIT_DB = -40.0
IDENTICAL_POWER_LIMIT_DB = 0.1


class DlGroup(ctypes.Structure):
    _fields_ = [
        ("flags", ctypes.c_uint32),
        ("lambda_", ctypes.c_uint32),
        ("floor_mask", ctypes.c_uint32),
        ("filter_shift", ctypes.c_int8 * 16),
        ("scale", ctypes.c_uint32 * 16),
        ("norm_exp", ctypes.c_int8 * 16),
        ("word_exp", (ctypes.c_uint8 * 16) * 4),
        ("energy", ctypes.c_uint32 * 16),
    ]


def bind(lib):
    u32p = ctypes.POINTER(ctypes.c_uint32)
    lib.sq_model_dl_filter.argtypes = [ctypes.POINTER(sq.Regs), ctypes.c_int, ctypes.c_int, ctypes.c_int,
                                       ctypes.c_uint32, u32p, u32p, ctypes.POINTER(DlGroup)]
    lib.sq_model_dl_filter.restype = ctypes.c_int
    lib.sq_model_dl_precode.argtypes = [ctypes.c_int, ctypes.c_int, u32p, u32p, u32p]
    lib.sq_model_dl_precode.restype = None
    lib.sq_model_dl_record.argtypes = [ctypes.POINTER(DlGroup), ctypes.c_int, ctypes.c_uint32, ctypes.c_uint32,
                                       ctypes.POINTER(ctypes.c_uint8)]
    lib.sq_model_dl_record.restype = None


def model_filter(lib, h_int, rho, mode, regs=sq.REGS_RESET):
    antennas, layers = h_int.shape
    h_words = np.ascontiguousarray(sq.pack_q15(h_int).reshape(-1))
    w_words = np.zeros(antennas * layers, dtype=np.uint32)
    group = DlGroup()
    if lib.sq_model_dl_filter(ctypes.byref(sq.Regs(*regs)), mode, antennas, layers, rho,
                              sq.as_u32_ptr(h_words), sq.as_u32_ptr(w_words), ctypes.byref(group)) != 0:
        raise ValueError("sq_model_dl_filter refused its arguments")
    return sq.unpack_q15(w_words).reshape(antennas, layers), group, w_words


def model_precode(lib, w_words, antennas, layers, s_int):
    s_words = np.ascontiguousarray(sq.pack_q15(s_int))
    z_words = np.zeros(antennas, dtype=np.uint32)
    lib.sq_model_dl_precode(antennas, layers, sq.as_u32_ptr(w_words), sq.as_u32_ptr(s_words),
                            sq.as_u32_ptr(z_words))
    return sq.unpack_q15(z_words)


def model_record(lib, group, layers, index, tag):
    record = (ctypes.c_uint8 * 128)()
    lib.sq_model_dl_record(ctypes.byref(group), layers, index, tag, record)
    return bytes(record)


def bits_needed(value):
    return value.bit_length() if value >= 0 else (-value - 1).bit_length()


def biased_exponent(word):
    return (word >> 23) & 0xFF


def coefficient_row(row, scale_exp):
    return [(fp.spec_f2fix(re, scale_exp + 15), fp.spec_f2fix(im, scale_exp + 15)) for re, im in row]


def row_scale(row):
    top = max(max(biased_exponent(re), biased_exponent(im)) for re, im in row)
    return 0 if top == 0 else 126 - top


def spec_dl_group(h_int, rho, mode, regs):
    """Second rendering of one downlink group: returns Wq (N x L complex), flags, lambda, mask, shifts,
    scales, norm exponents and energies."""
    _, pivot_thresh, retry_load, _, ref_floor = regs
    antennas, n = h_int.shape
    plane_ant = min(antennas, 16)
    h = [[(int(h_int[a, l].real), int(h_int[a, l].imag)) for l in range(n)] for a in range(antennas)]

    gram = np.zeros((n, n, 2), dtype=np.uint32)
    for i in range(n):
        for j in range(i, n):
            acc = sum(complex(h[a][i][0], -h[a][i][1]) * complex(*h[a][j]) for a in range(antennas))
            re = fp.spec_fix2f(int(acc.real), 30)
            im = 0 if i == j else fp.spec_fix2f(int(acc.imag), 30)
            gram[i, j] = (re, im)
            gram[j, i] = (re, im ^ 0x80000000 if i != j else 0)

    dmax = largest([int(gram[i, i, 0]) for i in range(n)])
    lambda0 = fp.flush(rho) if mode == 2 else 0
    flags, singular, inverse = 0, False, None
    for attempt in range(2):
        lam = lambda0 if attempt == 0 else add(lambda0, mul(retry_load, dmax))
        if attempt:
            flags |= sq.FLAG_RETRIED
        loaded = gram.copy()
        for i in range(n):
            loaded[i, i, 0] = add(int(gram[i, i, 0]), lam)
        ref = largest([int(loaded[i, i, 0]) for i in range(n)])
        if le(ref, ref_floor):
            flags |= sq.FLAG_REF_FLOOR | sq.FLAG_SINGULAR
            singular = True
            break
        failed, inverse = test_gj.python_gj(loaded.view(np.complex64).reshape(n, n),
                                            mul(pivot_thresh, mul(ref, ref)))
        if not failed:
            break
    else:
        flags |= sq.FLAG_SINGULAR
        singular = True

    if singular:
        b = [[(0, 0)] * n for _ in range(n)]
    else:
        words = inverse.view(np.uint32).reshape(n, n, 2)
        b = [[(int(words[j, l, 0]), int(words[j, l, 1])) for l in range(n)] for j in range(n)]

    def precoder_pass(coefficients):
        return [[sum(complex(*h[a][l]) * complex(coefficients[j][l][0], -coefficients[j][l][1]) for l in range(n))
                 for j in range(n)] for a in range(antennas)]

    norm_exp = [row_scale(b[j]) for j in range(n)]
    formed = precoder_pass([coefficient_row(b[j], norm_exp[j]) for j in range(n)])

    mask, scales, energies = 0, [], []
    floor = mul(dmax, (42 + 127) << 23)
    for j in range(n):
        energy = 0
        for p in range(antennas // plane_ant):
            parts = []
            for a in range(p * plane_ant, (p + 1) * plane_ant):
                parts += [int(formed[a][j].real), int(formed[a][j].imag)]
            shift = max(0, max(bits_needed(v) for v in parts) - 15)
            word = sum(round_half_up(v, shift) ** 2 for v in parts)
            energy = add(energy, fp.spec_fix2f(word, -2 * shift))
        energies.append(energy)
        scale = 0
        if not singular:
            if not le(energy, floor):
                k = 30 + norm_exp[j]
                power = 0 if k < -126 else 0x7F800000 if k > 127 else (k + 127) << 23
                scale = mul(fp.spec_rsqrt(energy), power)
            if scale & 0x7FFFFFFF in (0, 0x7F800000):
                scale = 0
                flags |= sq.FLAG_LAYER_FLOOR
                mask |= 1 << j
        scales.append(scale)

    folded, shifts = [], []
    for j in range(n):
        row = [(mul(re, scales[j]), mul(im, scales[j])) for re, im in b[j]]
        e1 = row_scale(row)
        folded.append(coefficient_row(row, e1))
        shifts.append(min(63, max(-16, 15 + e1)))

    written = precoder_pass(folded)
    w = np.zeros((antennas, n), dtype=complex)
    for a in range(antennas):
        for j in range(n):
            w[a, j] = (round_half_up(int(written[a][j].real), shifts[j])
                       + 1j * round_half_up(int(written[a][j].imag), shifts[j]))
    return w, flags, lam, mask, shifts, scales, norm_exp, energies


def spec_precode(w, s_int):
    z = []
    for a in range(w.shape[0]):
        acc = sum(complex(int(w[a, j].real), int(w[a, j].imag)) * complex(int(s.real), int(s.imag))
                  for j, s in enumerate(s_int))
        z.append(round_half_up(int(acc.real), 15) + 1j * round_half_up(int(acc.imag), 15))
    return np.array(z)


def spec_record(flags, lam, mask, shifts, scales, index, tag):
    record = bytearray(128)
    record[0:4] = ((index & 0xFFFF) | (1 << 16) | (flags << 24)).to_bytes(4, "little")
    record[4:8] = lam.to_bytes(4, "little")
    record[8:12] = tag.to_bytes(4, "little")
    record[12:16] = mask.to_bytes(4, "little")
    for k, (shift, scale) in enumerate(zip(shifts, scales)):
        record[0x10 + k] = shift & 0xFF
        record[0x40 + 4 * k:0x44 + 4 * k] = scale.to_bytes(4, "little")
    return bytes(record)


def bit_exact(lib, check, rng, groups):
    scenarios = []
    for index in range(groups):
        antennas = int(rng.choice([8, 16, 32, 64]))
        layers = int(rng.integers(1, min(antennas, 16) + 1))
        mode = int(rng.integers(1, 3))
        rms = 2.0 ** rng.uniform(-11, -1.5)
        if index % 3:
            h = rayleigh(rng, antennas, layers, rms)
            h = np.round(h * 2.0 ** rng.uniform(-2, 0, size=layers))
        else:
            h = controlled(rng, antennas, layers, rms, 100)
        rho = sq.f32_bits(antennas * rms ** 2 * 10 ** rng.uniform(-3, 0)) if mode == 2 else sq.f32_bits(rms)
        scenarios.append((f"random {antennas}x{layers} mode {mode} rms 2^{np.log2(rms):.1f}", h, rho, mode,
                          sq.REGS_RESET))

    h = rayleigh(rng, 16, 4, 2 ** -5)
    h[:, 3] = h[:, 1]
    scenarios.append(("identical columns ZF retried", h, 0, 1, sq.REGS_RESET))
    scenarios.append(("identical columns ZF without retry load", h, 0, 1,
                      sq.REGS_RESET[:2] + (0,) + sq.REGS_RESET[3:]))
    scenarios.append(("all zero ZF at the reference floor", np.zeros((32, 4)), 0, 1, sq.REGS_RESET))
    scenarios.append(("all zero RZF, every layer floored", np.zeros((32, 4)), sq.f32_bits(1e-4), 2, sq.REGS_RESET))
    scenarios.append(("all zero RZF with rho below the reference floor", np.zeros((16, 2)), sq.f32_bits(2 ** -40), 2,
                      sq.REGS_RESET))
    h = rayleigh(rng, 16, 3, 2 ** -4)
    h[:, 2] = 0
    scenarios.append(("one zero user ZF, retried and floored", h, 0, 1, sq.REGS_RESET))
    h = rayleigh(rng, 16, 2, 2 ** -3)
    h[:, 1] = h[:, 0]
    g00 = sq.bits_f32(fp.spec_fix2f(int(np.sum(np.abs(h[:, 0]) ** 2)), 30))
    scenarios.append(("identical columns RZF small rho, floored", h, sq.f32_bits(g00 * 2 ** -12.9), 2,
                      sq.REGS_RESET))
    scenarios.append(("one layer RZF subnormal rho", rayleigh(rng, 64, 1, 2 ** -7), 0x00000001, 2, sq.REGS_RESET))
    scenarios.append(("square 8x8 ZF", controlled(rng, 8, 8, 2 ** -3, 100), 0, 1, sq.REGS_RESET))
    h = np.zeros((8, 1), dtype=complex)
    h[3, 0] = 32767
    scenarios.append(("one antenna carries the column", h, 0, 1, sq.REGS_RESET))
    scenarios.append(("full scale", np.full((16, 2), 32767 - 32768j), sq.f32_bits(0.5), 2, sq.REGS_RESET))

    for index, (name, h, rho, mode, regs) in enumerate(scenarios):
        antennas, layers = h.shape
        w_model, group, w_words = model_filter(lib, h, rho, mode, regs)
        w, flags, lam, mask, shifts, scales, norm_exp, energies = spec_dl_group(h, rho, mode, regs)
        same = (np.array_equal(w, w_model) and flags == group.flags and lam == group.lambda_
                and mask == group.floor_mask and shifts == list(group.filter_shift[:layers])
                and scales == list(group.scale[:layers]) and norm_exp == list(group.norm_exp[:layers])
                and energies == list(group.energy[:layers]))

        s_int = np.round(rng.uniform(-12000, 12000, (4, layers)) + 1j * rng.uniform(-12000, 12000, (4, layers)))
        if index % 5 == 0:
            s_int[0] = 32767 + 32767j
        for s in s_int:
            same &= np.array_equal(spec_precode(w, s), model_precode(lib, w_words, antennas, layers, s))
        same &= model_record(lib, group, layers, index, 0x5EED0000 | index) == spec_record(
            flags, lam, mask, shifts, scales, index, 0x5EED0000 | index)
        check.expect(same, f"bit-exact {name}",
                     f"model flags {group.flags:#x} rendering {flags:#x}, W equal {np.array_equal(w, w_model)}, "
                     f"scales equal {scales == list(group.scale[:layers])}")
        expected = {
            "identical columns ZF retried": (sq.FLAG_RETRIED, 0),
            "identical columns ZF without retry load": (sq.FLAG_RETRIED | sq.FLAG_SINGULAR, 0),
            "all zero ZF at the reference floor": (sq.FLAG_REF_FLOOR | sq.FLAG_SINGULAR, 0),
            "all zero RZF, every layer floored": (sq.FLAG_LAYER_FLOOR, 0xF),
            "all zero RZF with rho below the reference floor": (sq.FLAG_REF_FLOOR | sq.FLAG_SINGULAR, 0),
            "one zero user ZF, retried and floored": (sq.FLAG_RETRIED | sq.FLAG_LAYER_FLOOR, 0x4),
            "identical columns RZF small rho, floored": (sq.FLAG_LAYER_FLOOR, 0x3),
        }.get(name)
        if expected is not None:
            check.expect((group.flags, group.floor_mask) == expected, f"flags {name}",
                         f"flags {group.flags:#x} mask {group.floor_mask:#x}")
        if name.startswith("random"):
            check.expect(group.flags == 0, f"no flag on {name}", f"flags {group.flags:#x}")


def loaded_precoder(h_int, lam):
    h = h_int / 2 ** 15
    gram = h.conj().T @ h
    w = h @ np.linalg.inv(gram + lam * np.eye(h.shape[1]))
    return h, w / np.linalg.norm(w, axis=0)


def double_precision(lib, check, rng, draws):
    rows = []

    # ZF leakage over condition numbers built through the SVD
    # condition number 1000 lies outside the specified range and is measured without a check
    for cond in (1, 10, 100, 1000):
        worst, values = -np.inf, []
        for draw in range(draws):
            antennas = int(rng.choice([16, 32, 64]))
            layers = int(rng.integers(2, min(antennas, 16) + 1))
            rms = 2.0 ** rng.uniform(-11, -1.5)
            h_int = controlled(rng, antennas, layers, rms, cond)
            w_int, group, _ = model_filter(lib, h_int, 0, 1)
            effective = (h_int / 2 ** 15).conj().T @ (w_int / 2 ** 15)
            diagonal = np.abs(np.diag(effective)) ** 2
            leakage = 10 * np.log10((np.sum(np.abs(effective) ** 2, axis=1) - diagonal) / diagonal)
            values += list(leakage)
            worst = max(worst, leakage.max())
            if leakage.max() > LEAKAGE_LIMIT_DB or group.flags:
                print(f"outlier ZF leakage cond {cond} draw {draw} {antennas}x{layers} rms 2^{np.log2(rms):.1f} "
                      f"flags {group.flags:#x} worst layer {leakage.max():.1f} dB")
        if cond <= 100:
            check.expect(worst <= LEAKAGE_LIMIT_DB, f"ZF leakage at condition number {cond}",
                         f"worst {worst:.1f} dB")
        rows.append(("ZF leakage", cond, np.median(values), worst))

    # RZF against the closed form, normalized per column
    for cond in (1, 10, 100):
        worst, values = -np.inf, []
        for draw in range(draws):
            antennas = int(rng.choice([16, 32, 64]))
            layers = int(rng.integers(1, min(antennas, 16) + 1))
            rms = 2.0 ** rng.uniform(-11, -1.5)
            h_int = controlled(rng, antennas, layers, rms, cond)
            rho = sq.f32_bits(antennas * rms ** 2 * 10 ** rng.uniform(-2, 0))
            w_int, group, _ = model_filter(lib, h_int, rho, 2)
            _, reference = loaded_precoder(h_int, sq.bits_f32(group.lambda_))
            error = 10 * np.log10(np.linalg.norm(w_int / 2 ** 15 - reference, axis=0) ** 2)
            values += list(error)
            worst = max(worst, error.max())
            if error.max() > RZF_ERROR_LIMIT_DB or group.flags:
                print(f"outlier RZF cond {cond} draw {draw} {antennas}x{layers} rms 2^{np.log2(rms):.1f} "
                      f"flags {group.flags:#x} worst column error {error.max():.1f} dB")
        check.expect(worst <= RZF_ERROR_LIMIT_DB, f"RZF against the closed form at condition number {cond}",
                     f"worst {worst:.1f} dB")
        rows.append(("RZF column error", cond, np.median(values), worst))

    # two identical users after the retry
    worst_power, worst_scale = 0.0, 0.0
    for draw in range(draws):
        antennas = int(rng.choice([8, 16, 32, 64]))
        layers = int(rng.integers(2, min(antennas, 16) + 1))
        rms = 2.0 ** rng.uniform(-11, -1)
        h_int = rayleigh(rng, antennas, layers, rms)
        h_int[:, 1] = h_int[:, 0]
        w_int, group, _ = model_filter(lib, h_int, 0, 1)
        h = h_int / 2 ** 15
        lam = sq.bits_f32(group.lambda_)
        b = np.linalg.inv(h.conj().T @ h + lam * np.eye(layers))
        scale = 1 / np.linalg.norm(h @ b, axis=0)
        power = 10 * np.log10(np.linalg.norm(w_int / 2 ** 15, axis=0) ** 2)
        got = np.array([sq.bits_f32(group.scale[k]) for k in range(layers)])
        scale_db = 20 * np.log10(got / scale)
        worst_power = max(worst_power, np.abs(power).max())
        worst_scale = max(worst_scale, np.abs(scale_db).max())
        ok = group.flags == sq.FLAG_RETRIED and np.abs(power).max() <= IDENTICAL_POWER_LIMIT_DB
        if not ok or np.abs(power).max() > 0.05:
            print(f"outlier identical users draw {draw} {antennas}x{layers} rms 2^{np.log2(rms):.1f} "
                  f"flags {group.flags:#x} column power {power.max():+.3f} {power.min():+.3f} dB")
        check.expect(ok, f"identical users after the retry draw {draw}", f"flags {group.flags:#x}")
    rows.append(("identical users, column power", "-", "-", worst_power))
    rows.append(("identical users, c_j against double", "-", "-", worst_scale))

    print(f"{'check':38} {'cond':>6} {'median dB':>10} {'worst dB':>9}")
    for name, cond, median, worst in rows:
        median = f"{median:10.1f}" if median != "-" else f"{'-':>10}"
        print(f"{name:38} {cond!s:>6} {median} {worst:9.3f}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--groups", type=int, default=40)
    parser.add_argument("--draws", type=int, default=200)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    lib = sq.load()
    bind(lib)
    rng = np.random.default_rng(args.seed)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.BEFORE_ROUNDING)
    check = Checker()

    bit_exact(lib, check, rng, args.groups)
    double_precision(lib, check, rng, args.draws)

    print(f"{check.passed} passed, {check.failed} failed")
    return 1 if check.failed else 0


if __name__ == "__main__":
    sys.exit(main())
