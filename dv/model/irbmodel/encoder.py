"""Staircase encoding."""

from .gf import inv, mul_table


def encode(table, info):
    """Systematic codeword from up to K information symbols (missing trailing ones are zero)."""
    q, n, k, m = table.q, table.n, table.k, table.m
    assert len(info) <= k
    codeword = [int(sym) for sym in info] + [0] * (n - len(info))
    product = mul_table(q)
    by_position = {row.row: row for row in table.rows}

    previous = 0
    for r in range(m):
        row = by_position[r]
        coeff = dict(zip(row.cols, row.h))
        syndrome = 0
        for col, h in coeff.items():
            if col < k:
                syndrome ^= product[h][codeword[col]]
        if r > 0:
            syndrome ^= product[coeff[k + r - 1]][previous]
        previous = product[syndrome][inv(q, coeff[k + r])]
        codeword[k + r] = previous
    return codeword
