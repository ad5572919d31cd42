import ctypes
import os
import pathlib

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
DEFAULT_LIB = ROOT / "build" / "model" / "libsq_model.so"

REGS_RESET = (184320, 0x33800000, 0x3C000000, 0x35800000, 0x2F800000)

FLAG_RETRIED = 0x01
FLAG_SINGULAR = 0x02
FLAG_REF_FLOOR = 0x04
FLAG_LAYER_FLOOR = 0x08
FLAG_SINR_SAT = 0x10


class Regs(ctypes.Structure):
    _fields_ = [(name, ctypes.c_uint32) for name in
                ("slot_len", "pivot_thresh", "retry_load", "mmse_floor", "ref_floor")]


class Group(ctypes.Structure):
    _fields_ = [
        ("flags", ctypes.c_uint32),
        ("lambda_", ctypes.c_uint32),
        ("floor_mask", ctypes.c_uint32),
        ("out_shift", ctypes.c_int8 * 16),
        ("sinr", ctypes.c_uint32 * 16),
        ("filter_shift", ctypes.c_int8 * 16),
    ]


def load(path=None):
    path = pathlib.Path(path or os.environ.get("SQ_MODEL_LIB", DEFAULT_LIB))
    if not path.is_file():
        raise FileNotFoundError(f"model library {path} not built (make -C dv/model lib)")
    lib = ctypes.CDLL(str(path))
    u32 = ctypes.c_uint32
    for name in ("sq_fadd", "sq_fsub", "sq_fmul"):
        getattr(lib, name).argtypes = [u32, u32]
        getattr(lib, name).restype = u32
    for name in ("sq_recip", "sq_rsqrt"):
        getattr(lib, name).argtypes = [u32]
        getattr(lib, name).restype = u32
    lib.sq_fix2f.argtypes = [ctypes.c_int64, ctypes.c_int]
    lib.sq_fix2f.restype = u32
    lib.sq_f2fix.argtypes = [u32, ctypes.c_int]
    lib.sq_f2fix.restype = ctypes.c_int16
    lib.sq_round_sat16.argtypes = [ctypes.c_int64, ctypes.c_int]
    lib.sq_round_sat16.restype = ctypes.c_int16
    lib.sq_recip_seed.argtypes = [ctypes.c_uint]
    lib.sq_recip_seed.restype = ctypes.c_uint8
    lib.sq_rsqrt_seed.argtypes = [ctypes.c_uint]
    lib.sq_rsqrt_seed.restype = ctypes.c_uint8
    lib.sq_model_gj.argtypes = [ctypes.c_int, ctypes.POINTER(u32), u32, ctypes.POINTER(u32)]
    lib.sq_model_gj.restype = ctypes.c_int
    lib.sq_model_ul_filter.argtypes = [ctypes.POINTER(Regs), ctypes.c_int, ctypes.c_int, ctypes.c_int,
                                       u32, ctypes.POINTER(u32), ctypes.POINTER(u32),
                                       ctypes.POINTER(Group)]
    lib.sq_model_ul_filter.restype = ctypes.c_int
    lib.sq_model_ul_detect.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.POINTER(u32),
                                       ctypes.POINTER(Group), ctypes.POINTER(u32), ctypes.POINTER(u32)]
    lib.sq_model_ul_detect.restype = None
    bind_jobs(lib)
    return lib


def f32_bits(value):
    return int(np.float32(value).view(np.uint32))


def bits_f32(bits):
    return float(np.uint32(bits).view(np.float32))


def pack_q15(values):
    """Complex array of integers to 32-bit words (re in 15:0, im in 31:16)."""
    values = np.asarray(values)
    re = np.asarray(values.real, dtype=np.int64) & 0xFFFF
    im = np.asarray(values.imag, dtype=np.int64) & 0xFFFF
    return (re | (im << 16)).astype(np.uint32)


def unpack_q15(words):
    words = np.asarray(words, dtype=np.uint32)
    re = (words & 0xFFFF).astype(np.uint16).view(np.int16).astype(np.int64)
    im = (words >> 16).astype(np.uint16).view(np.int16).astype(np.int64)
    return re + 1j * im


def as_u32_ptr(array):
    return array.ctypes.data_as(ctypes.POINTER(ctypes.c_uint32))


def gj(lib, matrix, thresh_bits):
    """Gauss-Jordan of the model on a complex64 matrix; returns (failed, inverse)."""
    n = matrix.shape[0]
    a = np.ascontiguousarray(matrix.astype(np.complex64)).view(np.uint32).copy()
    b = np.zeros(2 * n * n, dtype=np.uint32)
    failed = lib.sq_model_gj(n, as_u32_ptr(a), thresh_bits, as_u32_ptr(b))
    return failed, b.view(np.complex64).reshape(n, n)


def ul_filter(lib, h_int, sigma2_bits, mode=0, regs=REGS_RESET):
    """Uplink filter of one group: h_int is N x L complex integers. Returns (W, group)."""
    antennas, layers = h_int.shape
    h_words = np.ascontiguousarray(pack_q15(h_int).reshape(-1))
    w_words = np.zeros(layers * antennas, dtype=np.uint32)
    group = Group()
    reg = Regs(*regs)
    if lib.sq_model_ul_filter(ctypes.byref(reg), mode, antennas, layers, sigma2_bits,
                              as_u32_ptr(h_words), as_u32_ptr(w_words), ctypes.byref(group)) != 0:
        raise ValueError("sq_model_ul_filter refused its arguments")
    return unpack_q15(w_words).reshape(layers, antennas), group, w_words


def ul_detect(lib, w_words, group, antennas, layers, y_int):
    """Detects every column of y_int (N x E complex integers); returns L x E complex integers."""
    out = np.zeros((layers, y_int.shape[1]), dtype=complex)
    x_words = np.zeros(layers, dtype=np.uint32)
    for element in range(y_int.shape[1]):
        y_words = np.ascontiguousarray(pack_q15(y_int[:, element]))
        lib.sq_model_ul_detect(antennas, layers, as_u32_ptr(w_words), ctypes.byref(group),
                               as_u32_ptr(y_words), as_u32_ptr(x_words))
        out[:, element] = unpack_q15(x_words)
    return out


class Result(ctypes.Structure):
    _fields_ = [
        ("status_word", ctypes.c_uint32),
        ("groups", ctypes.c_uint32),
        ("record_flags_or", ctypes.c_uint32),
        ("array_cycles", ctypes.c_uint64),
        ("inv_cycles", ctypes.c_uint64),
    ]


READ8 = ctypes.CFUNCTYPE(ctypes.c_uint8, ctypes.c_void_p, ctypes.c_uint64)
WRITE8 = ctypes.CFUNCTYPE(None, ctypes.c_void_p, ctypes.c_uint64, ctypes.c_uint8)


class Mem(ctypes.Structure):
    _fields_ = [("read8", READ8), ("write8", WRITE8), ("ctx", ctypes.c_void_p)]


class SparseMemory:
    """Byte-addressed memory in 4 KB pages; unwritten bytes read as 0."""

    PAGE = 4096

    def __init__(self):
        self.pages = {}
        self.writes = 0

    def page(self, addr, create):
        key = addr // self.PAGE
        if key not in self.pages and create:
            self.pages[key] = bytearray(self.PAGE)
        return self.pages.get(key)

    def read8(self, addr):
        page = self.page(addr, False)
        return page[addr % self.PAGE] if page is not None else 0

    def write8(self, addr, value):
        self.page(addr, True)[addr % self.PAGE] = value
        self.writes += 1

    def write(self, addr, data):
        for offset, value in enumerate(bytes(data)):
            self.write8(addr + offset, value)

    def read(self, addr, length):
        return bytes(self.read8(addr + offset) for offset in range(length))


def run_job(lib, memory, desc_addr, regs=REGS_RESET):
    """Runs one descriptor through sq_model_run_job on a SparseMemory; returns (rc, Result)."""
    read8 = READ8(lambda ctx, addr: memory.read8(addr))
    write8 = WRITE8(lambda ctx, addr, value: memory.write8(addr, value))
    mem = Mem(read8, write8, None)
    result = Result()
    reg = Regs(*regs)
    rc = lib.sq_model_run_job(ctypes.byref(reg), ctypes.byref(mem), desc_addr, ctypes.byref(result))
    return rc, result


def bind_jobs(lib):
    lib.sq_model_run_job.argtypes = [ctypes.POINTER(Regs), ctypes.POINTER(Mem), ctypes.c_uint64,
                                     ctypes.POINTER(Result)]
    lib.sq_model_run_job.restype = ctypes.c_int
    lib.sq_model_reset.argtypes = []
    lib.sq_model_reset.restype = None
