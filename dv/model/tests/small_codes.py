"""Small staircase codes built locally for the model tests."""

from dataclasses import dataclass, field

import galois
import numpy as np


@dataclass
class Row:
    row: int
    cols: list
    h: list
    hinv: list


@dataclass
class Table:
    name: str
    q: int
    n: int
    k: int
    m: int
    p: int
    dmax: int
    offset: int
    scale: int
    dc_max: int
    dv_max: int
    columns: list = field(default_factory=list)
    rows: list = field(default_factory=list)


def staircase_code(q, n, k, dc, seed, offset=None, scale=29, shuffle_rows=True):
    """Random staircase code: row r holds parity K + r, parity K + r - 1 and information columns."""
    rng = np.random.default_rng(seed)
    field_class = galois.GF(q)
    m = n - k
    info_uses = np.zeros(k, dtype=int)
    rows = []
    for r in range(m):
        parity = [k + r] if r == 0 else [k + r - 1, k + r]
        want = dc - len(parity)

        # Least-used information columns first, random among equals
        order = np.lexsort((rng.random(k), info_uses))
        info = sorted(int(c) for c in order[:want])
        info_uses[info] += 1
        cols = info + parity
        h = [int(x) for x in rng.integers(1, q, len(cols))]
        hinv = [int(x) for x in np.reciprocal(field_class(h))]
        rows.append(Row(r, cols, h, hinv))
    if shuffle_rows:
        rows = [rows[i] for i in rng.permutation(m)]
    params = {64: (8, 40, 8), 256: (9, 70, 3)}[q]
    p, dmax, default_offset = params
    col_weight = np.bincount([c for row in rows for c in row.cols], minlength=n)
    return Table(
        name=f"test_{q}_{n}_{k}",
        q=q, n=n, k=k, m=m, p=p, dmax=dmax,
        offset=default_offset if offset is None else offset,
        scale=scale,
        dc_max=max(len(row.cols) for row in rows),
        dv_max=int(col_weight.max()),
        columns=[(0, j) for j in range(n)],
        rows=rows,
    )


def parity_matrix(table):
    field_class = galois.GF(table.q)
    H = field_class.Zeros((table.m, table.n))
    for row in table.rows:
        for col, h in zip(row.cols, row.h):
            H[row.row, col] = h
    return H
