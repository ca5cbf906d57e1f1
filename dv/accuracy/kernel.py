"""ctypes front end of the compiled decoder kernel, built on first use."""

import ctypes
import dataclasses
import hashlib
import os
import pathlib
import subprocess

import numpy as np

from irbmodel.chan import chan_list
from irbmodel.gf import mul_table
from irbmodel.params import CHAN_FLOOR_OFFSET, CN_FLOOR_OFFSET, MBITS, NM, VMAX

SOURCE = pathlib.Path(__file__).resolve().with_name("irb_kernel.cpp")
BUILD_DIR = pathlib.Path(__file__).resolve().parents[2] / "build" / "accuracy"
COMPILE = ["g++", "-O2", "-std=c++17", "-shared", "-fPIC", "-Wall", "-Wextra", "-Werror"]

FLOOR_MODES = {"full_last": 0, "exact": 1, "last_minus": 2, "full_minus": 3}
POST_FLOOR_MODES = {"sum": 0, "dropped": 1, "kept_minus": 2, "sum_minus": 3}


@dataclasses.dataclass
class Options:
    """Arithmetic of one decoder variant. product_options() gives the specification's."""

    nm: int
    vmax: int
    p: int
    dmax: int
    chan_float: bool = False
    frac_bits: int = 0
    mu_enable: bool = True
    offset: int = 0
    scale: int = 32
    ecn_exact: bool = False
    floor_mode: str = "last_minus"
    floor_delta: int = 0
    bubble_rows: int = 2
    bubble_cols: int = 2
    extra_steps: int = 0
    post_floor_mode: str = "sum"
    post_floor_delta: int = 0
    chan_floor_delta: int = 0

    def packed(self):
        fields = dataclasses.astuple(self)
        values = list(fields)
        names = [f.name for f in dataclasses.fields(self)]
        values[names.index("floor_mode")] = FLOOR_MODES[self.floor_mode]
        values[names.index("post_floor_mode")] = POST_FLOOR_MODES[self.post_floor_mode]
        return (ctypes.c_int64 * len(values))(*[int(v) for v in values])


def product_options(table):
    return Options(nm=NM[table.q], vmax=VMAX[table.q], p=table.p, dmax=table.dmax,
                   offset=table.offset, scale=table.scale, floor_delta=CN_FLOOR_OFFSET[table.q],
                   chan_floor_delta=CHAN_FLOOR_OFFSET[table.q])


class _Code(ctypes.Structure):
    _fields_ = [
        ("q", ctypes.c_int64),
        ("n", ctypes.c_int64),
        ("m", ctypes.c_int64),
        ("row_start", ctypes.POINTER(ctypes.c_int64)),
        ("cols", ctypes.POINTER(ctypes.c_int64)),
        ("h", ctypes.POINTER(ctypes.c_int64)),
        ("hinv", ctypes.POINTER(ctypes.c_int64)),
        ("mul", ctypes.POINTER(ctypes.c_int64)),
    ]


def build():
    """Compile the kernel unless a library of this exact source exists.

    The library is named after the source's hash, so a run in progress keeps
    the library it started with when the source changes.
    """
    digest = hashlib.sha256(SOURCE.read_bytes()).hexdigest()[:16]
    library = BUILD_DIR / f"libirbkernel-{digest}.so"
    if library.exists():
        return library
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    scratch = library.with_suffix(f".{os.getpid()}.tmp")
    subprocess.run(COMPILE + ["-o", str(scratch), str(SOURCE)], check=True)
    scratch.replace(library)
    return library


def _pointer(array):
    return array.ctypes.data_as(ctypes.POINTER(ctypes.c_int64))


@dataclasses.dataclass
class KernelResult:
    decisions: list
    iterations: int
    converged: bool
    syndrome_weight: int
    hard_decisions: list
    posteriors: np.ndarray = None
    messages: np.ndarray = None


class Kernel:
    def __init__(self, table):
        self.lib = ctypes.CDLL(str(build()))
        self.lib.irb_decode.restype = ctypes.c_int
        self.table = table
        q = table.q
        self.q = q
        self.bits = MBITS[q]

        # Edge arrays in the table's row order
        starts = [0]
        cols, h, hinv = [], [], []
        for row in table.rows:
            cols += row.cols
            h += row.h
            hinv += row.hinv
            starts.append(len(cols))
        self.edges = len(cols)
        self._arrays = [np.array(a, dtype=np.int64) for a in (starts, cols, h, hinv)]
        self._arrays.append(np.array(mul_table(q), dtype=np.int64).reshape(-1))
        self.code = _Code(q, table.n, table.m, *[_pointer(a) for a in self._arrays])

    def decode(self, sym_samples, max_iter, options, state=False):
        """Decode one frame given as the model's list of (sums, count, shortened)."""
        n = self.table.n
        sums = np.zeros((n, self.bits), dtype=np.int64)
        counts = np.zeros(n, dtype=np.int64)
        shortened = np.zeros(n, dtype=np.int64)
        for j, (symbol_sums, count, short) in enumerate(sym_samples):
            sums[j] = symbol_sums
            counts[j] = count
            shortened[j] = bool(short)
        return self.decode_arrays(sums, max_iter, options, counts, shortened, state)

    def decode_arrays(self, sums, max_iter, options, counts=None, shortened=None, state=False):
        """Decode one frame from an (N, m) array of sums, by default one reception of every symbol."""
        n = self.table.n
        sums = np.ascontiguousarray(sums, dtype=np.int64)
        counts = np.ones(n, dtype=np.int64) if counts is None else counts
        shortened = np.zeros(n, dtype=np.int64) if shortened is None else shortened
        decisions = np.zeros(n, dtype=np.int64)
        hard = np.zeros(n, dtype=np.int64)
        converged = np.zeros(1, dtype=np.int64)
        weight = np.zeros(1, dtype=np.int64)
        cap = min(options.nm, self.q)
        posteriors = np.zeros((n, 2 + 2 * cap), dtype=np.int64) if state else None
        messages = np.zeros((self.edges, 2 + 2 * cap), dtype=np.int64) if state else None
        none = ctypes.POINTER(ctypes.c_int64)()
        iterations = self.lib.irb_decode(
            ctypes.byref(self.code), options.packed(), _pointer(sums), _pointer(counts),
            _pointer(shortened), max_iter, _pointer(decisions), _pointer(converged),
            _pointer(weight), _pointer(hard),
            _pointer(posteriors) if state else none, _pointer(messages) if state else none)
        return KernelResult([int(x) for x in decisions], iterations, bool(converged[0]), int(weight[0]),
                            [int(x) for x in hard], posteriors, messages)

    def channel_lists(self, sym_samples, options, mod):
        """The model's channel lists of one frame in the kernel's layout, and their hard decisions."""
        cap = min(options.nm, self.q)
        lists = np.zeros((self.table.n, 2 + 2 * cap), dtype=np.int64)
        hard = np.zeros(self.table.n, dtype=np.int64)
        for j, (sums, count, short) in enumerate(sym_samples):
            msg, hard[j] = chan_list(sums, count, short, self.q, options.p, options.dmax, mod)
            lists[j, 0] = len(msg.entries)
            lists[j, 1] = msg.floor
            for e, (sym, val) in enumerate(msg.entries):
                lists[j, 2 + 2 * e] = sym
                lists[j, 3 + 2 * e] = val
        return lists, hard

    def decode_mod(self, sym_samples, max_iter, options, mod, state=False):
        """Decode one frame of any modulation, its channel lists made by the model (options.dmax is dmax_b)."""
        lists, hard = self.channel_lists(sym_samples, options, mod)
        n = self.table.n
        decisions = np.zeros(n, dtype=np.int64)
        converged = np.zeros(1, dtype=np.int64)
        weight = np.zeros(1, dtype=np.int64)
        cap = min(options.nm, self.q)
        posteriors = np.zeros((n, 2 + 2 * cap), dtype=np.int64) if state else None
        messages = np.zeros((self.edges, 2 + 2 * cap), dtype=np.int64) if state else None
        none = ctypes.POINTER(ctypes.c_int64)()
        self.lib.irb_decode_lists.restype = ctypes.c_int
        iterations = self.lib.irb_decode_lists(
            ctypes.byref(self.code), options.packed(), _pointer(lists), _pointer(hard), max_iter,
            _pointer(decisions), _pointer(converged), _pointer(weight),
            _pointer(posteriors) if state else none, _pointer(messages) if state else none)
        return KernelResult([int(x) for x in decisions], iterations, bool(converged[0]), int(weight[0]),
                            [int(x) for x in hard], posteriors, messages)
