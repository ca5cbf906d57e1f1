# Floating-point QSPA reference
import itertools

import numpy as np
import pytest

from irbmodel.encoder import encode
from irbmodel.gf import inv, mul
from irbmodel.qspa import (Graph, channel_llr, check_update, decode_qspa, log_posteriors, sigma2_of,
                           walsh_hadamard)
from irbmodel.ratematch import received_symbols
from small_codes import Row, Table, staircase_code

MBITS = {64: 6, 256: 8}


def noiseless_samples(cw, q):
    return [([32 if (sym >> i) & 1 else -32 for i in range(MBITS[q])], 1, False) for sym in cw]


def test_transform_turns_xor_convolution_into_product():
    rng = np.random.default_rng(0)
    a = rng.random(64)
    b = rng.random(64)
    direct = np.zeros(64)
    for x, y in itertools.product(range(64), repeat=2):
        direct[x ^ y] += a[x] * b[y]
    via = walsh_hadamard(walsh_hadamard(a) * walsh_hadamard(b)) / 64
    assert np.allclose(via, direct)


@pytest.mark.parametrize("q", [64, 256])
def test_check_update_matches_brute_force(q):
    rng = np.random.default_rng(q)
    h = [int(x) for x in rng.integers(1, q, 3)]
    table = Table("one_row", q, 3, 1, 1, 8, 40, 8, 29, 3, 1,
                  rows=[Row(0, [0, 1, 2], h, [inv(q, x) for x in h])])
    prob = rng.random((1, 3, q)) ** 4
    prob /= prob.sum(axis=2, keepdims=True)
    got = check_update(Graph(table), prob)[0]

    # Sum over every pair of the other two symbols, which fixes the third
    for edge in range(3):
        first, second = [k for k in range(3) if k != edge]
        expect = np.zeros(q)
        for x, y in itertools.product(range(q), repeat=2):
            total = mul(q, h[first], x) ^ mul(q, h[second], y)
            expect[mul(q, inv(q, h[edge]), total)] += prob[0, first, x] * prob[0, second, y]
        assert np.allclose(got[edge], expect / expect.sum())


@pytest.mark.parametrize("q, n, k, dc", [(64, 142, 71, 4), (256, 106, 53, 4)])
def test_noiseless_decodes_in_one_iteration(q, n, k, dc):
    table = staircase_code(q, n, k, dc, seed=n)
    rng = np.random.default_rng(1)
    cw = encode(table, [int(x) for x in rng.integers(0, q, k)])
    decisions, done = decode_qspa(table, noiseless_samples(cw, q), sigma2_of(table, 2.0))
    assert list(decisions[0]) == cw
    assert done[0] == 1


def test_corrects_noisy_frames_at_high_snr():
    table = staircase_code(64, 142, 71, 4, seed=5)
    rng = np.random.default_rng(2)
    cws = [encode(table, [int(x) for x in rng.integers(0, 64, 71)]) for _ in range(8)]
    frames = [received_symbols(table, cw, rng, ebn0_db=3.0) for cw in cws]
    decisions, done = decode_qspa(table, frames, sigma2_of(table, 3.0))
    hard = [[sum(1 << i for i in range(6) if sums[i] > 0) for sums, _, _ in f] for f in frames]
    assert hard != cws
    assert (decisions == np.array(cws)).all()
    assert done.all()


def test_posteriors_on_a_tree_equal_exact_marginals():
    """Two rows sharing one column form a tree, where two iterations give the exact symbol marginals."""
    q = 64
    rng = np.random.default_rng(q + 1)
    h = [[int(x) for x in rng.integers(1, q, 3)] for _ in range(2)]
    rows = [Row(0, [0, 1, 2], h[0], [inv(q, x) for x in h[0]]),
            Row(1, [2, 3, 4], h[1], [inv(q, x) for x in h[1]])]
    table = Table("tree", q, 5, 3, 2, 8, 40, 8, 29, 3, 2, rows=rows)
    sigma2 = 0.8
    samples = [([int(x) for x in rng.integers(-60, 61, MBITS[q])], 1, False) for _ in range(5)]
    got = log_posteriors(table, samples, sigma2, 3)[0]

    # Every codeword from the free symbols 0, 1 and 3, weighted by its channel likelihood
    llr = channel_llr(q, samples, sigma2)
    x0, x1, x3 = np.meshgrid(np.arange(q), np.arange(q), np.arange(q), indexing="ij")
    x0, x1, x3 = x0.ravel(), x1.ravel(), x3.ravel()
    product = np.array([[mul(q, a, b) for b in range(q)] for a in range(q)])
    x2 = product[inv(q, h[0][2]), product[h[0][0], x0] ^ product[h[0][1], x1]]
    x4 = product[inv(q, h[1][2]), product[h[1][0], x2] ^ product[h[1][1], x3]]
    words = np.stack([x0, x1, x2, x3, x4], axis=1)
    weight = sum(llr[j, words[:, j]] for j in range(5))
    weight = np.exp(weight - weight.max())
    for j in range(5):
        marginal = np.bincount(words[:, j], weights=weight, minlength=q)
        assert np.allclose(np.exp(got[j]), marginal / marginal.sum(), rtol=1e-6, atol=1e-12)


def test_channel_llr_is_the_gaussian_log_likelihood():
    """Differences between symbols equal the squared-distance differences over 2 sigma^2."""
    rng = np.random.default_rng(3)
    sigma2 = 0.6
    sums = [int(x) for x in rng.integers(-100, 100, 6)]
    llr = channel_llr(64, [(sums, 1, False)], sigma2)[0]
    y = np.array(sums) / 32.0
    points = 2.0 * ((np.arange(64)[:, None] >> np.arange(6)) & 1) - 1.0
    exact = -((y[None] - points) ** 2).sum(axis=1) / (2 * sigma2)
    assert np.allclose(llr - llr[0], exact - exact[0])


@pytest.mark.parametrize("q,mod,b,amp", [(64, 1, 2, 24), (64, 2, 3, 12), (256, 1, 2, 24)])
def test_qam_llr_is_the_gaussian_symbol_likelihood(q, mod, b, amp):
    """Per dimension the k-fold sum's Gaussian likelihood of each Gray-labelled level, multiplied over dimensions."""
    rng = np.random.default_rng(4 + mod)
    sigma2 = 0.3
    D = MBITS[q] // b
    gray = {level ^ (level >> 1): level for level in range(2 ** b)}
    for count in (1, 3):
        sums = [int(x) for x in rng.integers(-100 * count, 100 * count, D)]
        llr = channel_llr(q, [(sums, count, False)], sigma2, mod)[0]
        exact = np.zeros(q)
        for x in range(q):
            for d in range(D):
                level = gray[(x >> (b * d)) & (2 ** b - 1)]
                mean = count * (2 * level - 2 ** b + 1)
                exact[x] -= (sums[d] / amp - mean) ** 2 / (2 * count * sigma2)
        assert np.allclose(llr - llr[0], exact - exact[0])


@pytest.mark.parametrize("mod,ebn0", [(1, 5.0), (2, 8.0)])
def test_qspa_corrects_noisy_qam_frames(mod, ebn0):
    table = staircase_code(64, 142, 71, 4, seed=5)
    rng = np.random.default_rng(20 + mod)
    cws = [encode(table, [int(x) for x in rng.integers(0, 64, 71)]) for _ in range(6)]
    frames = [received_symbols(table, cw, rng, ebn0_db=ebn0, mod=mod) for cw in cws]
    decisions, done = decode_qspa(table, frames, sigma2_of(table, ebn0, mod), mod=mod)
    llr_hard = [list(np.argmax(channel_llr(64, f, 1.0, mod), axis=1)) for f in frames]
    assert llr_hard != cws
    assert (decisions == np.array(cws)).all()
    assert done.all()
