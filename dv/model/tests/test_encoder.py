# Staircase encoding against a field-matrix solve
import galois
import numpy as np
import pytest

from irbmodel.encoder import encode
from small_codes import parity_matrix, staircase_code


@pytest.mark.parametrize("q, n, k, dc", [(64, 142, 71, 4), (64, 40, 20, 6), (256, 106, 53, 4), (256, 24, 12, 8)])
def test_encode_matches_solve(q, n, k, dc):
    table = staircase_code(q, n, k, dc, seed=n + dc)
    field_class = galois.GF(q)
    H = parity_matrix(table)
    rng = np.random.default_rng(q + n)
    for _ in range(5):
        info = field_class(rng.integers(0, q, k))
        codeword = encode(table, [int(x) for x in info])

        parity = np.linalg.solve(H[:, k:], -(H[:, :k] @ info))
        assert codeword[:k] == [int(x) for x in info]
        assert codeword[k:] == [int(x) for x in parity]
        assert not np.any(H @ field_class(codeword))


def test_encode_short_info_pads_zero():
    table = staircase_code(64, 40, 20, 4, seed=9)
    info = list(range(1, 15))
    codeword = encode(table, info)
    assert codeword[:20] == info + [0] * 6
    assert not np.any(parity_matrix(table) @ galois.GF(64)(codeword))


def test_all_zero():
    table = staircase_code(256, 24, 12, 4, seed=2)
    assert encode(table, [0] * 12) == [0] * 24
