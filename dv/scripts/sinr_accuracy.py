#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import sq_model_lib as sq  # noqa: E402


def block_sinr(w_model, h, sigma2):
    gains = np.abs(w_model @ h) ** 2
    signal = np.diag(gains)
    interference = gains.sum(axis=1) - signal
    noise = sigma2 * np.sum(np.abs(w_model) ** 2, axis=1)
    return signal / (interference + noise)


def mmse_sinr(h, sigma2):
    b = np.linalg.inv(h.conj().T @ h + sigma2 * np.eye(h.shape[1]))
    return 1.0 / (sigma2 * np.real(np.diag(b))) - 1.0


def main():
    parser = argparse.ArgumentParser(description="Post-detection SINR of the uplink MMSE filter "
                                     "against double precision on Rayleigh draws.")
    parser.add_argument("--draws", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--antennas", type=int, default=64)
    parser.add_argument("--layers", type=int, default=8)
    parser.add_argument("--snr-db", type=float, default=30.0)
    parser.add_argument("--levels", default="-6,-2",
                        help="channel rms levels as log2 exponents, comma separated")
    parser.add_argument("--tolerance-db", type=float, default=0.1)
    args = parser.parse_args()

    lib = sq.load()
    antennas, layers = args.antennas, args.layers
    misses = 0
    total_layers = 0
    summary = []

    for level_index, text in enumerate(args.levels.split(",")):
        rms = 2.0 ** float(text)
        sigma2 = rms ** 2 * 10 ** (-args.snr_db / 10)
        sigma2_bits = sq.f32_bits(sigma2)
        sigma2_used = sq.bits_f32(sigma2_bits)
        deviation = []
        record_deviation = []
        quantized_deviation = []
        own_deviation = []
        level_misses = 0
        flagged = 0
        clipped = 0

        for draw in range(args.draws):
            rng = np.random.default_rng([args.seed, level_index, draw])
            h = (rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers)))
            h *= rms / np.sqrt(2)
            scaled = h * 2 ** 15
            h_int = np.clip(np.round(scaled.real), -32768, 32767) + 1j * np.clip(np.round(scaled.imag), -32768, 32767)
            clipped += int(np.any(np.abs(scaled.real) > 32767) or np.any(np.abs(scaled.imag) > 32767))

            w, group, _ = sq.ul_filter(lib, h_int, sigma2_bits, mode=0)
            flagged += group.flags != 0
            g = np.array(group.out_shift[:layers], dtype=float) - 18
            w_model = w / 2.0 ** (15 + g[:, None])

            got = 10 * np.log10(block_sinr(w_model, h, sigma2_used))
            want = 10 * np.log10(mmse_sinr(h, sigma2_used))
            recorded = 10 * np.log10(np.array([sq.bits_f32(group.sinr[k]) for k in range(layers)]))
            # the double-precision MMSE filter of the Q1.15 channel shows the input rounding alone
            hq = h_int / 2 ** 15
            w_input = np.linalg.inv(hq.conj().T @ hq + sigma2_used * np.eye(layers)) @ hq.conj().T
            quantized = 10 * np.log10(block_sinr(w_input, h, sigma2_used))
            deviation.extend(got - want)
            quantized_deviation.extend(quantized - want)
            own_deviation.extend(got - quantized)
            record_deviation.extend(recorded - want)

            for k in np.flatnonzero(np.abs(got - want) > args.tolerance_db):
                level_misses += 1
                print(f"MISS level rms {rms:.4g} draw {draw} seed [{args.seed}, {level_index}, {draw}] "
                      f"layer {k}: block {got[k]:.3f} dB, double {want[k]:.3f} dB, "
                      f"deviation {got[k] - want[k]:+.3f} dB")

        deviation = np.array(deviation)
        record_deviation = np.array(record_deviation)
        quantized_deviation = np.array(quantized_deviation)
        own_deviation = np.array(own_deviation)
        misses += level_misses
        total_layers += deviation.size
        summary.append((rms, deviation, record_deviation, quantized_deviation, own_deviation, level_misses,
                        flagged, clipped))

    print(f"{args.draws} draws per level, {antennas} antennas, {layers} layers, UL MMSE, "
          f"SNR {args.snr_db:g} dB, tolerance {args.tolerance_db:g} dB, seed {args.seed}")
    print(f"{'rms':>9} {'mean dB':>9} {'worst dB':>9} {'p99 |dB|':>9} {'input dB':>10} "
          f"{'own dB':>9} {'record dB':>10} {'misses':>7} {'flagged':>7} {'clipped':>7}")
    for rms, deviation, record_deviation, quantized_deviation, own_deviation, level_misses, flagged, clipped \
            in summary:
        def worst(values):
            return values[np.argmax(np.abs(values))]
        print(f"{rms:9.4g} {deviation.mean():+9.4f} {worst(deviation):+9.4f} "
              f"{np.percentile(np.abs(deviation), 99):9.4f} {worst(quantized_deviation):+10.4f} "
              f"{worst(own_deviation):+9.4f} {worst(record_deviation):+10.4f} {level_misses:7d} {flagged:7d} {clipped:7d}")
    print(f"{total_layers - misses} passed, {misses} failed")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
