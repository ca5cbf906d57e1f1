"""Field arithmetic on plain integer symbols."""

import hashlib
import json
import os
from functools import lru_cache
from importlib.metadata import version
from pathlib import Path

import numpy as np

# galois compiles its kernels in every new process, which costs each test process a few seconds, so
# the tables it gives are kept in the build folder and read back by later processes. Importing galois
# alone takes most of a second, so it is imported only when a table or field has to be built.
CACHE = Path(os.environ.get("IRB_GF_CACHE", Path(__file__).resolve().parents[3] / "build" / "gf_cache"))


@lru_cache(maxsize=None)
def gf(q):
    import galois

    return galois.GF(q)


def _digest(table):
    return hashlib.sha256(json.dumps(table).encode()).hexdigest()


def _read(path, check):
    """The table in path, or None when the file is missing, unreadable, altered or breaks check."""
    try:
        saved = json.loads(path.read_text())
        table = saved["table"]
        if saved["sha256"] != _digest(table) or not check(table):
            return None
        return table
    except (OSError, ValueError, KeyError, TypeError, IndexError):
        return None


def cached_table(name, make, check):
    """A table built by make, kept in the cache under the galois version that built it.

    A cache file that is missing, truncated or altered is built again. check must hold for every
    table read back.
    """
    path = CACHE / f"{name}_{version('galois')}.json"
    table = _read(path, check)
    if table is not None:
        return table
    table = make()
    if not check(table):
        raise RuntimeError(f"galois gave a {name} table that breaks the field rules")
    try:
        CACHE.mkdir(parents=True, exist_ok=True)
        scratch = path.with_suffix(f".{os.getpid()}.tmp")
        scratch.write_text(json.dumps({"table": table, "sha256": _digest(table)}))
        os.replace(scratch, path)
    except OSError:
        pass
    return table


def _is_mul_table(q, table):
    """Shape, zero, one, commutativity, and every nonzero row a permutation of the nonzero symbols."""
    if len(table) != q or any(len(row) != q for row in table):
        return False
    nonzero = set(range(1, q))
    return (table[0] == [0] * q and table[1] == list(range(q))
            and all(table[a][b] == table[b][a] for a in range(q) for b in range(a))
            and all(table[a][0] == 0 and set(table[a][1:]) == nonzero for a in range(1, q)))


def _is_inv_table(q, table):
    products = mul_table(q)
    return (len(table) == q and table[0] == 0
            and all(0 < table[a] < q and products[a][table[a]] == 1 for a in range(1, q)))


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
    return cached_table(f"mul{q}", lambda: _mul_table(q), lambda table: _is_mul_table(q, table))


@lru_cache(maxsize=None)
def inv_table(q):
    return cached_table(f"inv{q}", lambda: _inv_table(q), lambda table: _is_inv_table(q, table))


def mul(q, a, b):
    return mul_table(q)[a][b]


def inv(q, a):
    if a == 0:
        raise ZeroDivisionError("zero has no inverse")
    return inv_table(q)[a]
