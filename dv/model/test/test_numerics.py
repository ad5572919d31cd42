import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import sq_model_lib as sq  # noqa: E402

SINR_MAX = 0x49800000
RESET = sq.REGS_RESET


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def expect(self, condition, name, detail=""):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {name} {detail}")


def rayleigh(rng, antennas, layers, rms):
    h = (rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers))) / np.sqrt(2)
    h_int = np.round(h * rms * 2 ** 15)
    return np.clip(h_int.real, -32768, 32767) + 1j * np.clip(h_int.imag, -32768, 32767)


def controlled(rng, antennas, layers, rms, cond):
    """Channel whose Gram matrix has the given condition number."""
    u, _ = np.linalg.qr(rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers)))
    v, _ = np.linalg.qr(rng.standard_normal((layers, layers)) + 1j * rng.standard_normal((layers, layers)))
    singular = np.sqrt(np.geomspace(1.0, 1.0 / cond, layers))
    h = (u * singular) @ v.conj().T
    h *= rms * np.sqrt(antennas * layers) / np.linalg.norm(h)
    h_int = np.round(h * 2 ** 15)
    return np.clip(h_int.real, -32768, 32767) + 1j * np.clip(h_int.imag, -32768, 32767)


def samples(rng, h_int, sigma2, count):
    layers = h_int.shape[1]
    symbols = (rng.choice([-1, 1], (layers, count)) + 1j * rng.choice([-1, 1], (layers, count))) / np.sqrt(2)
    noise = (rng.standard_normal((h_int.shape[0], count)) + 1j * rng.standard_normal((h_int.shape[0], count)))
    y = (h_int / 2 ** 15) @ symbols + noise * np.sqrt(sigma2 / 2)
    y_int = np.round(y * 2 ** 15)
    return np.clip(y_int.real, -32768, 32767) + 1j * np.clip(y_int.imag, -32768, 32767)


def ideal(h_int, y_int, lam):
    """Unbiased linear estimate in double precision, in Q4.12 units."""
    h = h_int / 2 ** 15
    b = np.linalg.inv(h.conj().T @ h + lam * np.eye(h.shape[1]))
    mu = 1 - lam * np.real(np.diag(b))
    return (np.diag(1 / mu) @ b @ h.conj().T @ (y_int / 2 ** 15)) * 2 ** 12


def ideal_sinr(h_int, sigma2, lam):
    h = h_int / 2 ** 15
    b = np.linalg.inv(h.conj().T @ h + lam * np.eye(h.shape[1]))
    bkk = np.real(np.diag(b))
    s = np.sum(np.abs(b) ** 2, axis=1)
    mu = 1 - lam * bkk
    return mu ** 2 / (sigma2 * (bkk - lam * s) + lam ** 2 * (s - bkk ** 2))


def run_group(lib, h_int, sigma2, mode, regs=RESET, y_int=None):
    w, group, w_words = sq.ul_filter(lib, h_int, sq.f32_bits(sigma2), mode, regs)
    x = None
    if y_int is not None:
        x = sq.ul_detect(lib, w_words, group, h_int.shape[0], h_int.shape[1], y_int)
    return w, group, x


def sinr_db(group, layers):
    return 10 * np.log10(np.array([sq.bits_f32(group.sinr[k]) for k in range(layers)]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()
    lib = sq.load()
    rng = np.random.default_rng(args.seed)
    check = Checker()

    # all-zero channel, ZF and MMSE
    h_zero = np.zeros((64, 8), dtype=complex)
    y = samples(rng, rayleigh(rng, 64, 8, 2 ** -6), 1e-3, 4)
    w, group, x = run_group(lib, h_zero, 0.0, 1, y_int=y)
    check.expect(group.flags == sq.FLAG_REF_FLOOR | sq.FLAG_SINGULAR and not w.any() and not x.any()
                 and all(group.sinr[k] == 0 for k in range(16)) and group.lambda_ == 0
                 and list(group.out_shift[:8]) == [18] * 8 and group.floor_mask == 0,
                 "all-zero channel ZF", f"flags {group.flags:#x}")
    w, group, x = run_group(lib, h_zero, 1e-3, 0, y_int=y)
    check.expect(group.flags == sq.FLAG_LAYER_FLOOR and group.floor_mask == 0xFF and not w.any()
                 and not x.any() and group.lambda_ == sq.f32_bits(1e-3)
                 and all(group.sinr[k] == 0 for k in range(16)),
                 "all-zero channel MMSE", f"flags {group.flags:#x} mask {group.floor_mask:#x}")

    # two identical user columns under ZF, at two levels 30 dB apart
    for rms in (2 ** -4, 2 ** -4 / 31.6):
        h = rayleigh(rng, 64, 4, rms)
        h[:, 2] = h[:, 1]
        sigma2 = 1e-3 * rms ** 2 * 64
        y = samples(rng, h, sigma2, 8)
        w, group, x = run_group(lib, h, sigma2, 1, y_int=y)
        lam = sq.bits_f32(group.lambda_)
        dmax = np.max(np.sum(np.abs(h / 2 ** 15) ** 2, axis=0))
        want = ideal_sinr(h, sigma2, lam)
        got = np.array([sq.bits_f32(group.sinr[k]) for k in range(4)])
        check.expect(group.flags & (sq.FLAG_RETRIED | sq.FLAG_SINGULAR) == sq.FLAG_RETRIED
                     and abs(lam / (dmax * 2 ** -7) - 1) < 1e-6,
                     f"identical columns ZF retried rms {rms:.2e}", f"flags {group.flags:#x} lambda {lam:.3e}")
        check.expect(np.max(np.abs(10 * np.log10(got / want))) < 0.01 and got[1] < 1.0 and got[2] < 1.0,
                     f"identical columns ZF SINR against double with the same loading rms {rms:.2e}",
                     f"model {10 * np.log10(got)} double {10 * np.log10(want)}")

    h = rayleigh(rng, 64, 4, 2 ** -6)
    h[:, 3] = h[:, 0]
    no_retry_load = (RESET[0], RESET[1], 0, RESET[3], RESET[4])
    w, group, x = run_group(lib, h, 1e-4, 1, no_retry_load, samples(rng, h, 1e-4, 4))
    check.expect(group.flags == sq.FLAG_RETRIED | sq.FLAG_SINGULAR and not w.any() and not x.any()
                 and all(group.sinr[k] == 0 for k in range(16)),
                 "identical columns ZF without retry loading is singular", f"flags {group.flags:#x}")

    # MMSE with sigma^2 = 0 saturates the SINR
    h = rayleigh(rng, 64, 8, 2 ** -6)
    y = samples(rng, h, 0.0, 16)
    w, group, x = run_group(lib, h, 0.0, 0, y_int=y)
    error = np.max(np.abs(x - ideal(h, y, 0.0)))
    check.expect(group.flags == sq.FLAG_SINR_SAT and all(group.sinr[k] == SINR_MAX for k in range(8))
                 and error <= 2, "MMSE sigma2 0 saturates", f"flags {group.flags:#x} error {error:.2f}")

    # layers = 1, 8x8 ZF and 64x8 MMSE against double precision
    cases = [("layers 1 MMSE 16 antennas", 16, 1, 0, 2 ** -5, 1e-4),
             ("layers 1 ZF 64 antennas", 64, 1, 1, 2 ** -6, 1e-5),
             ("8x8 ZF condition 100", 8, 8, 1, 2 ** -3, 1e-4),
             ("64x8 MMSE", 64, 8, 0, 2 ** -6, 2.56e-4 * 2 ** -12),
             ("32x3 MMSE", 32, 3, 0, 2 ** -2, 1e-2),
             ("64x8 MMSE near full scale", 64, 8, 0, 2 ** -3.5, 1e-3 * 2 ** -7)]
    for name, antennas, layers, mode, rms, sigma2 in cases:
        filter_error = detect_error = output_error = sinr_error = 0.0
        flagged = 0
        for _ in range(20):
            if antennas == layers:
                h = controlled(rng, antennas, layers, rms, 100)
            else:
                h = rayleigh(rng, antennas, layers, rms)
            y = samples(rng, h, sigma2, 24)
            w, group, x = run_group(lib, h, sigma2, mode, y_int=y)
            lam = sigma2 if mode == 0 else 0.0
            flagged += group.flags != 0

            # filter against double precision, scaled back by the row exponent
            hd = h / 2 ** 15
            b = np.linalg.inv(hd.conj().T @ hd + lam * np.eye(layers))
            mu = 1 - lam * np.real(np.diag(b))
            w_double = np.diag(1 / mu) @ b @ hd.conj().T
            g = np.array(group.out_shift[:layers], dtype=float) - 18
            w_model = w / 2.0 ** (15 + g[:, None])
            filter_error = max(filter_error, np.max(np.linalg.norm(w_model - w_double, axis=1)
                                                    / np.linalg.norm(w_double, axis=1)))

            # detection of the model's own filter, and the whole chain
            detect_error = max(detect_error, np.max(np.abs(x - w_model @ (y / 2 ** 15) * 2 ** 12)))
            reference = ideal(h, y, lam)
            scale = max(1.0, np.max(np.abs(reference)) / 4096)
            output_error = max(output_error, np.max(np.abs(x - reference)) / scale)
            want = ideal_sinr(h, sigma2, lam)
            sinr_error = max(sinr_error, np.max(np.abs(sinr_db(group, layers) - 10 * np.log10(want))))
        figures = (f"flagged {flagged}, filter error 2^{np.log2(filter_error):.1f}, detection error "
                   f"{detect_error:.2f} LSB, output error {output_error:.1f} LSB, SINR error {sinr_error:.4f} dB")
        print(f"{name}: {figures}")
        check.expect(flagged == 0 and filter_error < 2 ** -11 and detect_error <= 1.0 and output_error <= 24
                     and sinr_error < 0.01, name, figures)

    # Rayleigh 30 dB below nominal is never flagged
    flagged = 0
    for _ in range(50):
        h = rayleigh(rng, 64, 8, 2 ** -6 / 31.6)
        for mode in (0, 1):
            w, group, x = run_group(lib, h, 1e-3 * (2 ** -6 / 31.6) ** 2, mode)
            flagged += group.flags != 0
    check.expect(flagged == 0, "Rayleigh 30 dB below nominal not flagged", f"{flagged} flagged")

    print(f"{check.passed} passed, {check.failed} failed")
    return 1 if check.failed else 0


if __name__ == "__main__":
    sys.exit(main())
