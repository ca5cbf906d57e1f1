"""Field arithmetic on plain integer symbols."""

import json
import os
from functools import lru_cache
from pathlib import Path

import galois
import numpy as np

# galois compiles its kernels in every new process, which costs each test process a few seconds, so
# the tables it gives are kept in the build folder and read back by later processes
CACHE = Path(os.environ.get("IRB_GF_CACHE", Path(__file__).resolve().parents[3] / "build" / "gf_cache"))


@lru_cache(maxsize=None)
def gf(q):
    return galois.GF(q)


def _cached(name, make):
    path = CACHE / f"{name}_{galois.__version__}.json"
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        pass
    table = make()
    try:
        CACHE.mkdir(parents=True, exist_ok=True)
        scratch = path.with_suffix(f".{os.getpid()}.tmp")
        scratch.write_text(json.dumps(table))
        os.replace(scratch, path)
    except OSError:
        pass
    return table


def _mul_table(q):
    field = gf(q)
    elements = field.elements
    table = np.asarray(np.multiply.outer(elements, elements), dtype=np.int64)
    return [list(map(int, row)) for row in table]


def _inv_table(q):
    field = gf(q)
    table = [0] * q
    for a in range(1, q):
        table[a] = int(np.reciprocal(field(a)))
    return table


@lru_cache(maxsize=None)
def mul_table(q):
    return _cached(f"mul{q}", lambda: _mul_table(q))


@lru_cache(maxsize=None)
def inv_table(q):
    return _cached(f"inv{q}", lambda: _inv_table(q))


def mul(q, a, b):
    return mul_table(q)[a][b]


def inv(q, a):
    if a == 0:
        raise ZeroDivisionError("zero has no inverse")
    return inv_table(q)[a]
