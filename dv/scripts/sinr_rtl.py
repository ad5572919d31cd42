#!/usr/bin/env python3
import argparse
import struct
import subprocess
import sys
from pathlib import Path

import numpy as np

ANTENNAS = 64
LAYERS = 8
PLANE_ANT = 16
PLANES = ANTENNAS // PLANE_ANT
SYMBOLS = 6
GROUPS_PER_JOB = 250
DATA_BASE = 0x2_0000_0000
REGION = 0x100_0000
FULL_SCALE = 0x7FFF
OUTPUT_LIMIT = 7.0


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bits_f32(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def align64(value):
    return -(-value // 64) * 64


def block_sinr(w, h, sigma2):
    gains = np.abs(w @ h) ** 2
    signal = np.diag(gains)
    interference = gains.sum(axis=1) - signal
    noise = sigma2 * np.sum(np.abs(w) ** 2, axis=1)
    return signal / (interference + noise)


def mmse_sinr(h, sigma2):
    b = np.linalg.inv(h.conj().T @ h + sigma2 * np.eye(h.shape[1]))
    return 1.0 / (sigma2 * np.real(np.diag(b))) - 1.0


def hadamard(size):
    matrix = np.ones((1, 1), dtype=int)
    while matrix.shape[0] < size:
        matrix = np.block([[matrix, matrix], [matrix, -matrix]])
    return matrix


PROBES = hadamard(ANTENNAS)


def probe_amplitude(h, sigma2):
    """Largest probe amplitude whose outputs stay inside Q4.12 for the unbiased MMSE filter."""
    w = np.linalg.inv(h.conj().T @ h + sigma2 * np.eye(LAYERS)) @ h.conj().T
    w /= np.real(np.diag(w @ h))[:, None]
    bound = np.max(np.sum(np.abs(w), axis=1))
    return int(min(FULL_SCALE, np.floor(OUTPUT_LIMIT * 2 ** 15 / bound)))


def draw_channel(seed, level_index, draw, rms):
    # the same draws as the measurement on the reference model
    rng = np.random.default_rng([seed, level_index, draw])
    h = rng.standard_normal((ANTENNAS, LAYERS)) + 1j * rng.standard_normal((ANTENNAS, LAYERS))
    h *= rms / np.sqrt(2)
    scaled = h * 2 ** 15
    h_int = np.clip(np.round(scaled.real), -32768, 32767) + 1j * np.clip(np.round(scaled.imag), -32768, 32767)
    return h, h_int


class Job:
    """One UL MMSE job, one draw per group, one Hadamard probe per resource element."""

    def __init__(self, base, level_index, first_draw, count, sigma2_bits, slot):
        self.level_index = level_index
        self.first_draw = first_draw
        self.count = count
        self.sigma2_bits = sigma2_bits
        self.slot = slot
        self.subcarriers = 12 * count
        self.plane_stride = align64(4 * PLANE_ANT * self.subcarriers)
        self.sym_stride = self.plane_stride * PLANES
        self.lay_stride = align64(4 * LAYERS * self.subcarriers)
        self.block = align64(4 * ANTENNAS * LAYERS)
        self.h = base
        self.y = self.h + align64(self.block * count)
        self.x = self.y + align64(self.sym_stride * SYMBOLS)
        self.rec = self.x + align64(self.lay_stride * SYMBOLS)
        self.end = self.rec + 128 * count

    def descriptor(self):
        ctrl = 0 | 0 << 1 | ANTENNAS << 4 | LAYERS << 11 | 1 << 16 | SYMBOLS << 20 | self.slot << 24
        return struct.pack("<IIIIQQQQIIII", ctrl, (self.count - 1) << 16, self.sigma2_bits, 0x5100 + self.slot,
                           self.h, self.y, self.x, self.rec, self.sym_stride, self.plane_stride,
                           self.lay_stride, 0)

    def channel_lines(self, g, h_int):
        block = np.zeros(self.block // 4, dtype=np.uint32)
        for p in range(PLANES):
            for layer in range(LAYERS):
                values = h_int[p * PLANE_ANT:(p + 1) * PLANE_ANT, layer]
                re = values.real.astype(np.int64) & 0xFFFF
                im = values.imag.astype(np.int64) & 0xFFFF
                offset = PLANE_ANT * (LAYERS * p + layer)
                block[offset:offset + PLANE_ANT] = (re | im << 16).astype(np.uint32)
        data = block.tobytes()
        base = self.h + g * self.block
        return [f"mem {base + i:016x} {data[i:i + 64].hex()}" for i in range(0, len(data), 64)]

    def element_address(self, g, element, plane):
        symbol, c = divmod(element, 12)
        return self.y + symbol * self.sym_stride + plane * self.plane_stride + 4 * PLANE_ANT * (12 * g + c)

    def probe_lines(self, g, amplitude):
        lines = []
        for e in range(ANTENNAS):
            values = (PROBES[e] * amplitude) & 0xFFFF
            for p in range(PLANES):
                data = values[p * PLANE_ANT:(p + 1) * PLANE_ANT].astype("<u4").tobytes()
                lines.append(f"mem {self.element_address(g, e, p):016x} {data.hex()}")
        return lines

    def output_address(self, g, element, layer):
        symbol, c = divmod(element, 12)
        return self.x + symbol * self.lay_stride + 4 * (LAYERS * (12 * g + c) + layer)


def read_dump(path):
    lines = {}
    with open(path) as handle:
        for text in handle:
            kind, addr, data = text.split()
            if kind != "w":
                raise ValueError(f"unparsed dump line: {text.strip()}")
            lines[int(addr, 16)] = bytes.fromhex(data)[::-1]
    return lines


def read_word(lines, addr):
    line = lines.get(addr & ~63)
    if line is None:
        raise KeyError(f"output word at 0x{addr:x} not written by the block")
    return struct.unpack("<I", line[addr & 63:(addr & 63) + 4])[0]


def to_complex(word):
    re = word & 0xFFFF
    im = word >> 16
    return complex(re - 0x10000 if re & 0x8000 else re, im - 0x10000 if im & 0x8000 else im)


def main():
    parser = argparse.ArgumentParser(description="Post-detection SINR of the RTL's uplink MMSE filter "
                                     "against double precision on Rayleigh draws.")
    parser.add_argument("--draws", type=int, default=1000, help="draws per channel level")
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--snr-db", type=float, default=30.0)
    parser.add_argument("--levels", default="-6,-2", help="channel rms levels as log2 exponents")
    parser.add_argument("--tolerance-db", type=float, default=0.1)
    parser.add_argument("--sim", required=True, help="top-level simulator")
    parser.add_argument("--work", required=True, help="folder for the case file, dump and log")
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    case = work / "sinr_rtl.txt"
    dump = work / "sinr_rtl.dump"
    log = work / "sinr_rtl.log"

    # inputs
    levels = [float(text) for text in args.levels.split(",")]
    jobs, channels, amplitudes = [], {}, {}
    lines = ["sq-case 1 sinr_rtl"]
    base = DATA_BASE
    for level_index, exponent in enumerate(levels):
        rms = 2.0 ** exponent
        sigma2_bits = f32_bits(rms ** 2 * 10 ** (-args.snr_db / 10))
        for first in range(0, args.draws, GROUPS_PER_JOB):
            count = min(GROUPS_PER_JOB, args.draws - first)
            job = Job(base, level_index, first, count, sigma2_bits, len(jobs))
            base = -(-job.end // REGION) * REGION
            for g in range(count):
                h, h_int = draw_channel(args.seed, level_index, first + g, rms)
                amplitude = probe_amplitude(h_int / 2 ** 15, bits_f32(sigma2_bits))
                channels[(level_index, first + g)] = h
                amplitudes[(level_index, first + g)] = amplitude
                lines.extend(job.channel_lines(g, h_int))
                lines.extend(job.probe_lines(g, amplitude))
            jobs.append(job)
    lines.extend(f"desc {job.descriptor().hex()}" for job in jobs)
    case.write_text("\n".join(lines) + "\n")

    # the RTL run, bit-exact against the reference model in the testbench
    dump.unlink(missing_ok=True)
    command = [args.sim, "+test=case_sinr_rtl", f"+case_dir={work}", f"+dump={dump}", "+seed=1",
               "+verilator+seed+1", "+verilator+rand+reset+2", f"+verilator+coverage+file+{work}/sinr_rtl.cov"]
    with open(log, "w") as handle:
        code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode
    verdict = [text for text in log.read_text(errors="replace").splitlines() if text.startswith(("PASS ", "FAIL "))]
    if code != 0 or not verdict or not verdict[-1].startswith("PASS case_sinr_rtl"):
        print(f"simulation of the SINR jobs failed (exit {code}, log {log})")
        print("0 passed, 1 failed")
        print("FAIL sinr_rtl")
        return 1

    # effective filter of each draw from its responses to the Hadamard probes
    outputs = read_dump(dump)
    clipped = 0
    misses = 0
    total = 0
    summary = []
    for level_index, exponent in enumerate(levels):
        rms = 2.0 ** exponent
        sigma2 = bits_f32(f32_bits(rms ** 2 * 10 ** (-args.snr_db / 10)))
        deviation = []
        level_misses = 0
        for job in (job for job in jobs if job.level_index == level_index):
            for g in range(job.count):
                draw = job.first_draw + g
                h = channels[(level_index, draw)]
                words = np.array([[read_word(outputs, job.output_address(g, e, layer)) for e in range(ANTENNAS)]
                                  for layer in range(LAYERS)], dtype=np.int64)
                x = np.vectorize(to_complex)(words)
                clipped += int(np.any(np.abs(x.real) >= 32767) or np.any(np.abs(x.imag) >= 32767))
                w = (x / 2 ** 12) @ PROBES * 2 ** 15 / (ANTENNAS * amplitudes[(level_index, draw)])
                got = 10 * np.log10(block_sinr(w, h, sigma2))
                want = 10 * np.log10(mmse_sinr(h, sigma2))
                deviation.extend(got - want)
                for k in np.flatnonzero(np.abs(got - want) > args.tolerance_db):
                    level_misses += 1
                    print(f"MISS level rms {rms:.4g} draw {draw} seed [{args.seed}, {level_index}, {draw}] "
                          f"layer {k}: RTL {got[k]:.3f} dB, double {want[k]:.3f} dB, "
                          f"deviation {got[k] - want[k]:+.3f} dB")
        deviation = np.array(deviation)
        misses += level_misses
        total += deviation.size
        summary.append((rms, deviation, level_misses))

    print(f"{args.draws} draws per level, {ANTENNAS} antennas, {LAYERS} layers, UL MMSE on the RTL, "
          f"SNR {args.snr_db:g} dB, tolerance {args.tolerance_db:g} dB, seed {args.seed}")
    print(f"{'rms':>9} {'mean dB':>9} {'worst dB':>9} {'p99 |dB|':>9} {'misses':>7}")
    for rms, deviation, level_misses in summary:
        worst = deviation[np.argmax(np.abs(deviation))]
        print(f"{rms:9.4g} {deviation.mean():+9.4f} {worst:+9.4f} "
              f"{np.percentile(np.abs(deviation), 99):9.4f} {level_misses:7d}")
    if clipped:
        print(f"{clipped} draws with a saturated probe output, so their filter is not measured")
    failed = misses + clipped
    print(f"{total - misses} passed, {failed} failed")
    print(("FAIL" if failed else "PASS") + " sinr_rtl")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
