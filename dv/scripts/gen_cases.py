#!/usr/bin/env python3
import argparse
import struct
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import sq_model_lib as sq  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
DATA_BASE = 0x2_0000_0000
CASE_NAMES = ("ul_condition", "ul_identical_columns", "ul_all_zero", "ul_square_8x8_zf", "ul_layers_1",
              "ul_mmse_sigma2_zero", "ul_planes_partial_group", "descriptors")
REGION = 0x10_0000


def q15(values):
    values = np.round(np.asarray(values) * 2 ** 15)
    return np.clip(values.real, -32768, 32767) + 1j * np.clip(values.imag, -32768, 32767)


def rayleigh(rng, antennas, layers, rms):
    h = rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers))
    return q15(h * rms / np.sqrt(2))


def controlled(rng, antennas, layers, rms, cond):
    """Channel whose Gram matrix has condition number cond, built through the SVD."""
    u, _ = np.linalg.qr(rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers)))
    v, _ = np.linalg.qr(rng.standard_normal((layers, layers)) + 1j * rng.standard_normal((layers, layers)))
    h = (u * np.sqrt(np.geomspace(1.0, 1.0 / cond, layers))) @ v.conj().T
    return q15(h * rms * np.sqrt(antennas * layers) / np.linalg.norm(h))


class Case:
    def __init__(self, name, regs=sq.REGS_RESET):
        self.name = name
        self.regs = regs
        self.memory = sq.SparseMemory()
        self.inputs = {}
        self.jobs = []
        self.next_region = DATA_BASE

    def region(self, size=REGION):
        base = self.next_region
        self.next_region += (size + REGION - 1) // REGION * REGION
        return base

    def put(self, addr, data):
        self.inputs[addr] = bytes(data)
        self.memory.write(addr, data)

    def descriptor(self, dir=0, mode=0, antennas=16, layers=4, group_size=1, symbols=1, slot=0,
                   first=0, last=0, noise=0.0, tag=0, h=0, inp=0, out=0, rec=0, ant_sym_stride=0,
                   ant_plane_stride=0, lay_sym_stride=0, noise_bits=None, ctrl_extra=0):
        ctrl = (dir | mode << 1 | antennas << 4 | layers << 11 | group_size << 16 | symbols << 20
                | slot << 24 | ctrl_extra) & 0xFFFFFFFF
        noise_bits = sq.f32_bits(noise) if noise_bits is None else noise_bits
        return struct.pack("<IIIIQQQQIIII", ctrl, first | last << 16, noise_bits, tag, h, inp, out, rec,
                           ant_sym_stride, ant_plane_stride, lay_sym_stride, 0)

    def uplink(self, rng, channels, mode, noise, symbols=1, group_size=1, first=0, last=None, slot=0, tag=None):
        """Uplink job over one channel per group; samples are the channel applied to QPSK plus noise."""
        antennas, layers = channels[0].shape
        groups = len(channels)
        if last is None:
            last = first + group_size * groups - 1
        if -(-(last - first + 1) // group_size) != groups:
            raise ValueError("one channel per group")
        plane_ant = min(antennas, 16)
        planes = antennas // plane_ant
        padded = 1 << (layers - 1).bit_length()
        subcarriers = 12 * (last + 1)
        block_bytes = -(-4 * antennas * layers // 64) * 64

        plane_stride = -(-4 * plane_ant * subcarriers // 64) * 64
        sym_stride = plane_stride * planes
        lay_stride = -(-4 * padded * subcarriers // 64) * 64
        h_base = self.region(groups * block_bytes)
        in_base = self.region(sym_stride * symbols)
        out_base = self.region(lay_stride * symbols)
        rec_base = self.region(128 * groups)

        for g, h_int in enumerate(channels):
            block = np.zeros(block_bytes // 4, dtype=np.uint32)
            for p in range(planes):
                for layer in range(layers):
                    offset = plane_ant * (layers * p + layer)
                    block[offset:offset + plane_ant] = sq.pack_q15(h_int[p * plane_ant:(p + 1) * plane_ant, layer])
            self.put(h_base + g * block_bytes, block.tobytes())

            rb_first = first + g * group_size
            rb_last = min(rb_first + group_size - 1, last)
            count = 12 * (rb_last - rb_first + 1)
            for s in range(symbols):
                qpsk = (rng.choice([-1, 1], (layers, count)) + 1j * rng.choice([-1, 1], (layers, count))) / 2
                noise_draw = rng.standard_normal((antennas, count)) + 1j * rng.standard_normal((antennas, count))
                y = q15((h_int / 2 ** 15) @ qpsk + noise_draw * np.sqrt(noise / 2))
                for p in range(planes):
                    words = sq.pack_q15(y[p * plane_ant:(p + 1) * plane_ant, :].T)
                    addr = in_base + s * sym_stride + p * plane_stride + 4 * plane_ant * 12 * rb_first
                    self.put(addr, words.tobytes())

        tag = len(self.jobs) + 0x100 if tag is None else tag
        return self.descriptor(0, mode, antennas, layers, group_size, symbols, slot, first, last, noise,
                               tag, h_base, in_base, out_base, rec_base, sym_stride, plane_stride, lay_stride)

    def add(self, desc):
        self.jobs.append(desc)

    def render(self):
        lib = sq.load()
        lib.sq_model_reset()
        lines = [f"sq-case 1 {self.name}",
                 "regs " + " ".join(f"{value:08x}" for value in self.regs)]
        for addr in sorted(self.inputs):
            data = self.inputs[addr]
            for offset in range(0, len(data), 64):
                chunk = data[offset:offset + 64]
                if any(chunk):
                    lines.append(f"mem {addr + offset:016x} {chunk.hex()}")
        desc_addr = self.region(64)
        for desc in self.jobs:
            self.memory.write(desc_addr, desc)
            rc, result = sq.run_job(lib, self.memory, desc_addr, self.regs)
            if rc != 0:
                raise RuntimeError(f"{self.name}: model error on a descriptor")
            lines.append(f"desc {desc.hex()}")
            lines.append(f"status {result.status_word:08x}")
        return "\n".join(lines) + "\n"


def check_file(lib, path):
    """Re-runs the committed descriptors on the committed memory image; returns the mismatches."""
    memory = sq.SparseMemory()
    regs = sq.REGS_RESET
    desc_addr = None
    mismatches = 0
    lib.sq_model_reset()
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "regs":
            regs = tuple(int(word, 16) for word in words[1:6])
        elif words[0] == "mem":
            memory.write(int(words[1], 16), bytes.fromhex(words[2]))
        elif words[0] == "desc":
            desc_addr = 0x3_0000_0000
            memory.write(desc_addr, bytes.fromhex(words[1]))
            rc, result = sq.run_job(lib, memory, desc_addr, regs)
        elif words[0] == "status":
            if desc_addr is None or rc != 0 or result.status_word != int(words[1], 16):
                mismatches += 1
                print(f"FAIL {path.name}: model status {result.status_word:08x}, file {words[1]}")
    return mismatches


def build(rng):
    cases = []
    level = 2 ** -6

    case = Case("ul_condition")
    case.add(case.uplink(rng, [controlled(rng, 16, 4, level, c) for c in (1, 10, 100)], 0, 1e-3 * level ** 2,
                         symbols=2))
    case.add(case.uplink(rng, [controlled(rng, 32, 8, 2 ** -4, c) for c in (1, 30, 100)], 1, 1e-3 * 2 ** -8,
                         first=10))
    cases.append(case)

    case = Case("ul_identical_columns")
    channels = []
    for rms in (2 ** -4, 2 ** -4 / 31.6, 2 ** -4):
        h = rayleigh(rng, 32, 4, rms)
        if len(channels) < 2:
            h[:, 2] = h[:, 1]
        channels.append(h)
    case.add(case.uplink(rng, channels, 1, 1e-3 * 2 ** -8))
    cases.append(case)

    case = Case("ul_all_zero")
    channels = [rayleigh(rng, 16, 4, level), np.zeros((16, 4)), rayleigh(rng, 16, 4, level)]
    case.add(case.uplink(rng, channels, 1, 1e-3 * level ** 2))
    case.add(case.uplink(rng, channels, 0, 1e-3 * level ** 2))
    cases.append(case)

    case = Case("ul_square_8x8_zf")
    case.add(case.uplink(rng, [controlled(rng, 8, 8, 2 ** -3, c) for c in (10, 100)], 1, 1e-4, symbols=2))
    cases.append(case)

    case = Case("ul_layers_1")
    case.add(case.uplink(rng, [rayleigh(rng, 64, 1, level) for _ in range(2)], 0, 1e-3 * level ** 2,
                         group_size=2, first=0, last=2))
    cases.append(case)

    case = Case("ul_mmse_sigma2_zero")
    case.add(case.uplink(rng, [rayleigh(rng, 64, 8, level)], 0, 0.0))
    cases.append(case)

    case = Case("ul_planes_partial_group")
    case.add(case.uplink(rng, [rayleigh(rng, 64, 6, level) for _ in range(2)], 0, 1e-3 * level ** 2,
                         group_size=4, first=268, last=272))
    cases.append(case)

    # field checks, one failing check per descriptor, then a slot filled to its budget
    case = Case("descriptors", (2000,) + sq.REGS_RESET[1:])
    good = dict(antennas=16, layers=2, symbols=1, first=0, last=0, noise=1e-3 * level ** 2)
    bad = [dict(antennas=12), dict(layers=9), dict(first=3, last=2), dict(group_size=3), dict(symbols=15),
           dict(ctrl_extra=1 << 19), dict(noise_bits=0xBF800000), dict(mode=2),
           dict(antennas=0, layers=0, symbols=0, group_size=0, first=5, last=1, noise_bits=0x7FC00000, mode=3)]
    template = case.uplink(rng, [rayleigh(rng, 16, 2, level)], 0, good["noise"], slot=3)
    fields = struct.unpack("<IIIIQQQQIIII", template)
    addresses = dict(h=fields[4], inp=fields[5], out=fields[6], rec=fields[7], ant_sym_stride=fields[8],
                     ant_plane_stride=fields[9], lay_sym_stride=fields[10])
    for index, change in enumerate(bad):
        settings = dict(good, **addresses, tag=0x200 + index, group_size=1)
        settings.update(change)
        case.add(case.descriptor(**settings))
    misaligned = dict(good, **addresses, tag=0x2FF, group_size=1)
    misaligned["out"] += 32
    case.add(case.descriptor(**misaligned))
    for index in range(100):
        case.add(case.descriptor(**dict(good, **addresses, tag=0x300 + index, group_size=1, slot=3)))
    case.add(case.descriptor(**dict(good, **addresses, tag=0x400, group_size=1, slot=4)))
    cases.append(case)
    return cases


def main():
    parser = argparse.ArgumentParser(description="Writes the committed top-level test cases.")
    parser.add_argument("--out", type=Path, default=ROOT / "dv" / "tests" / "cases" / "top")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--check", action="store_true",
                        help="compare the committed files with a fresh generation instead of writing")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    total = passed = failed = 0
    if not args.check:
        args.out.mkdir(parents=True, exist_ok=True)
    if args.check:
        # regenerating would tie the check to the LAPACK build, so the committed inputs are rerun instead
        lib = sq.load()
        for name in CASE_NAMES:
            path = args.out / f"{name}.txt"
            if path.is_file() and check_file(lib, path) == 0:
                passed += 1
            else:
                failed += 1
                print(f"FAIL {path.name} is missing or its status words differ from the model")
        print(f"{passed} passed, {failed} failed")
        return 1 if failed else 0
    for case in build(rng):
        if case.name not in CASE_NAMES:
            raise RuntimeError(f"case {case.name} is not listed in CASE_NAMES")
        text = case.render()
        path = args.out / f"{case.name}.txt"
        path.write_text(text)
        total += len(text)
        print(f"{path.name}: {len(case.jobs)} jobs, {len(text)} bytes")
    print(f"{total} bytes in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
