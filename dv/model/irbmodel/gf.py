"""Field arithmetic on plain integer symbols."""

from functools import lru_cache

import galois
import numpy as np


@lru_cache(maxsize=None)
def gf(q):
    return galois.GF(q)


@lru_cache(maxsize=None)
def mul_table(q):
    field = gf(q)
    elements = field.elements
    table = np.asarray(np.multiply.outer(elements, elements), dtype=np.int64)
    return [list(map(int, row)) for row in table]


@lru_cache(maxsize=None)
def inv_table(q):
    field = gf(q)
    table = [0] * q
    for a in range(1, q):
        table[a] = int(np.reciprocal(field(a)))
    return table


def mul(q, a, b):
    return mul_table(q)[a][b]


def inv(q, a):
    if a == 0:
        raise ZeroDivisionError("zero has no inverse")
    return inv_table(q)[a]
