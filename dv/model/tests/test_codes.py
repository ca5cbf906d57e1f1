"""Committed code tables: shape, banks, galois encoding checks and the table image."""

import json
import sys
from pathlib import Path

import galois
import numpy as np
import pytest

MODEL = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(MODEL))

from irbmodel import codes  # noqa: E402

CODE_DIR = MODEL.parent / "codes"

# name: q, N, K, p, dmax, offset c, scale
SHAPES = {
    "c64_142_small": (64, 142, 71, 8, 40, 8, 29),
    "c64_142_large": (64, 142, 71, 8, 40, 8, 29),
    "c64_378_large": (64, 378, 197, 8, 40, 1, 29),
    "c256_106_large": (256, 106, 53, 9, 70, 3, 29),
}
RANDOM_WORDS = 50


def load(name):
    return codes.load_table(CODE_DIR / f"{name}.json")


def check_matrix(table):
    field = galois.GF(table.q)
    H = field.Zeros((table.m, table.n))
    for row in table.rows:
        for col, h in zip(row.cols, row.h):
            H[row.row, col] = h
    return field, H


def staircase_parity(table, field, info):
    rows = {row.row: row for row in table.rows}
    parity = []
    for r in range(table.m):
        coeff = dict(zip(rows[r].cols, rows[r].h))
        acc = field(0)
        for col, h in coeff.items():
            if col < table.k:
                acc += field(h) * info[col]
        if r:
            acc += field(coeff[table.k + r - 1]) * parity[-1]
        parity.append(acc / field(coeff[table.k + r]))
    return field(np.array([int(x) for x in parity]))


@pytest.mark.parametrize("name", SHAPES)
def test_parameters_and_shape(name):
    table = load(name)
    q, n, k, p, dmax, offset, scale = SHAPES[name]
    assert (table.q, table.n, table.k, table.m) == (q, n, k, n - k)
    assert (table.p, table.dmax, table.offset, table.scale) == (p, dmax, offset, scale)
    assert table.build == name.rsplit("_", 1)[1]

    _, H = check_matrix(table)
    row_weight = (H != 0).sum(axis=1)
    col_weight = (H != 0).sum(axis=0)
    assert sorted(row.row for row in table.rows) == list(range(table.m))
    assert table.dc_max == row_weight.max() and table.dv_max == col_weight.max()
    assert list(col_weight[k:]) == [2] * (table.m - 1) + [1]
    if name.startswith("c64_378"):
        assert 3 <= row_weight.min() and row_weight.max() <= 8 and col_weight.max() <= 4
    else:
        assert set(row_weight) == {4}
        assert sorted(col_weight[:k]) == [2] * (k - 1) + [3]


@pytest.mark.parametrize("name", SHAPES)
def test_staircase_and_no_four_cycles(name):
    table = load(name)
    _, H = check_matrix(table)
    for r in range(table.m):
        assert H[r, table.k + r] != 0
        assert r == 0 or H[r, table.k + r - 1] != 0
        assert np.count_nonzero(np.asarray(H[r, table.k :])) == (2 if r else 1)

    support = (np.asarray(H) != 0).astype(int)
    overlap = support @ support.T
    np.fill_diagonal(overlap, 0)
    assert overlap.max() <= 1


@pytest.mark.parametrize("name", SHAPES)
def test_coefficients_and_inverses(name):
    table = load(name)
    field = galois.GF(table.q)
    for row in table.rows:
        assert len(row.cols) == len(row.h) == len(row.hinv)
        assert all(0 < h < table.q for h in row.h)
        assert np.all(field(list(row.h)) * field(list(row.hinv)) == 1)


@pytest.mark.parametrize("name", SHAPES)
def test_bank_rules(name):
    table = load(name)
    build = codes.BUILDS[table.build]
    assert table.q in build.fields and table.n <= build.n_max and table.m <= build.m_max
    assert table.dc_max <= build.dc_max and table.dv_max <= build.dv_max
    assert len(table.columns) == table.n
    assert len(set(table.columns)) == table.n
    assert all(0 <= bank < build.banks and 0 <= addr < build.depth for bank, addr in table.columns)
    for row in table.rows:
        assert len({table.columns[col][0] for col in row.cols}) == len(row.cols)


@pytest.mark.parametrize("name", SHAPES)
def test_encoding_against_field_solve(name):
    table = load(name)
    field, H = check_matrix(table)
    H_info, H_parity = H[:, : table.k], H[:, table.k :]
    assert np.linalg.matrix_rank(H_parity) == table.m

    # One solve with every word as a column of the right-hand side
    rng = np.random.default_rng(7)
    infos = field(rng.integers(0, table.q, (table.k, RANDOM_WORDS)))
    parities = [staircase_parity(table, field, infos[:, w]) for w in range(RANDOM_WORDS)]
    parities = field(np.array([[int(x) for x in parity] for parity in parities]).T)
    words = np.concatenate([infos, parities]).view(field)
    assert not np.any(H @ words)
    assert np.array_equal(np.linalg.solve(H_parity, -(H_info @ infos)), parities)


def test_table_image_of_a_small_table():
    table = codes.Table(
        name="tiny", build="small", q=64, n=3, k=1, m=2, p=8, dmax=40, offset=8, scale=29,
        dc_max=3, dv_max=2, columns=((0, 0), (1, 0), (0, 1)),
        rows=(
            codes.Row(1, (0, 1, 2), (5, 6, 7), (0x12, 0x1B, 0x1E)),
            codes.Row(0, (0, 1), (1, 2), (0x01, 0x2D)),
        ),
    )

    # 18 words, padded to 20
    assert codes.table_image(table) == [
        0x31425249, 0x00280800, 0x00010003, 0x00230002, 0x00001D08, 20, 0, 0,
        0x0000, 0x0001, 0x0100,
        0x00030001, 0x12050000, 0x1B060001, 0x1E070002,
        0x00020000, 0x01010000, 0x2D020001,
        0, 0,
    ]


@pytest.mark.parametrize("name", SHAPES)
def test_committed_image_and_headers(name):
    table = load(name)
    data = json.loads((CODE_DIR / f"{name}.json").read_text())
    assert data["generated_by"] == "dv/codes/irb_codegen.py"

    lines = (CODE_DIR / f"{name}.hex").read_text().splitlines()
    assert lines[0] == f"// Generated by dv/codes/irb_codegen.py from {name}.json; do not edit"
    words = [int(line, 16) for line in lines[1:]]
    assert words == codes.table_image(table)
    assert len(words) % 4 == 0 and words[5] == len(words)
    assert words[8 : 8 + table.n] == [bank | addr << 8 for bank, addr in table.columns]


def test_builds_share_the_c64_142_code():
    small, large = load("c64_142_small"), load("c64_142_large")
    assert sorted(small.rows, key=lambda row: row.row) == sorted(large.rows, key=lambda row: row.row)
