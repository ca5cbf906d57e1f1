# Channel lists against brute force and the reference formula
from fractions import Fraction
import math

import numpy as np
import pytest

from irbmodel.chan import chan_list, chan_par
from irbmodel.params import MBITS, NM, VMAX

PARAMS = {64: (8, 40), 256: (9, 70)}
AMP = 32
FLOOR_OFFSET = {64: 16, 256: 32}


def reference_recip(p, dmax, k):
    return math.floor(Fraction((2 ** p - 1) * 2 ** 24, k * k * dmax * AMP * AMP))


def direct_distance(sums, k, x, m):
    # Squared distance of the summed samples from the k-fold BPSK point of x
    return sum((sums[i] - k * AMP * (2 * ((x >> i) & 1) - 1)) ** 2 for i in range(m))


def direct_value(sums, k, x, q):
    p, dmax = PARAMS[q]
    m = MBITS[q]
    dmax_k = k * k * dmax * AMP * AMP
    d = min(direct_distance(sums, k, x, m), dmax_k)
    return ((dmax_k - d) * reference_recip(p, dmax, k)) >> 24


def brute_list(sums, k, q):
    """Sort all q symbols by (flip cost sum, rank mask) and take n_m + 1."""
    m = MBITS[q]
    hd = sum(1 << i for i in range(m) if sums[i] > 0)
    cost = [4 * k * AMP * abs(s) for s in sums]
    rank = {bit: r for r, bit in enumerate(sorted(range(m), key=lambda i: (cost[i], i)))}

    def key(x):
        flips = [i for i in range(m) if ((x ^ hd) >> i) & 1]
        return (sum(cost[i] for i in flips), sum(1 << rank[i] for i in flips))

    order = sorted(range(q), key=key)[: NM[q] + 1]
    values = [direct_value(sums, k, x, q) for x in order]
    shift = VMAX[q] - values[0]
    return [(x, v + shift) for x, v in zip(order, values)], hd


def random_sums(rng, q, k, coarse):
    m = MBITS[q]
    if coarse:
        # Few distinct magnitudes, so cost ties are common
        return [int(x) for x in rng.choice([-40, -8, -1, 0, 1, 8, 40], m)]
    return [int(x) for x in np.clip(rng.integers(-128, 128, m) * k // 2 + rng.integers(-6, 7, m), -512, 511)]


def test_chan_par():
    for q, (p, dmax) in PARAMS.items():
        for k in range(1, 16):
            dmax_k, recip = chan_par(p, dmax, k)
            assert dmax_k == k * k * dmax * 1024
            assert recip == reference_recip(p, dmax, k)
            assert 0 < recip < 2 ** 19
    assert chan_par(8, 40, 1) == (40960, 104448)


@pytest.mark.parametrize("q", [64, 256])
@pytest.mark.parametrize("coarse", [False, True])
def test_chan_list_brute_force(q, coarse):
    rng = np.random.default_rng(1000 + q + coarse)
    p, dmax = PARAMS[q]
    for trial in range(150):
        k = int(rng.integers(1, 16)) if trial % 3 else 1
        sums = random_sums(rng, q, k, coarse)
        msg, hd = chan_list(sums, k, False, q, p, dmax)
        expected, expected_hd = brute_list(sums, k, q)
        assert hd == expected_hd
        assert msg.entries == expected[: NM[q]]
        assert msg.floor == max(expected[NM[q]][1] - FLOOR_OFFSET[q], 0)
        assert len(msg) == NM[q]


def test_chan_values_match_algorithm_1():
    # Real-valued formula of the reference, one transmission, samples in units of 1/32
    rng = np.random.default_rng(7)
    for q, (p, dmax) in PARAMS.items():
        m = MBITS[q]
        for _ in range(100):
            sums = [int(x) for x in rng.integers(-90, 91, m)]
            msg, hd = chan_list(sums, 1, False, q, p, dmax)
            top = None
            for x in range(q):
                d = sum((sums[i] / AMP - (2 * ((x >> i) & 1) - 1)) ** 2 for i in range(m))
                exact = (dmax - min(d, dmax)) / dmax * (2 ** p - 1)
                if x == hd:
                    top = exact
            shift = VMAX[q] - top
            for x, v in msg.entries:
                d = sum((sums[i] / AMP - (2 * ((x >> i) & 1) - 1)) ** 2 for i in range(m))
                exact = (dmax - min(d, dmax)) / dmax * (2 ** p - 1)
                assert abs(v - (exact + shift)) < 2.0


def test_hard_decision_zero_sample():
    msg, hd = chan_list([0, 5, -5, 0, 1, -1], 1, False, 64, 8, 40)
    assert hd == 0b010010
    assert msg.entries[0] == (0b010010, 511)


@pytest.mark.parametrize("q", [64, 256])
def test_punctured(q):
    p, dmax = PARAMS[q]
    msg, hd = chan_list([0] * MBITS[q], 0, False, q, p, dmax)
    assert hd == 0
    assert msg.entries == [(s, VMAX[q]) for s in range(NM[q])]
    assert msg.floor == VMAX[q]


@pytest.mark.parametrize("q", [64, 256])
def test_shortened(q):
    p, dmax = PARAMS[q]
    msg, hd = chan_list([0] * MBITS[q], 0, True, q, p, dmax)
    assert hd == 0
    assert msg.entries == [(0, VMAX[q])]
    assert msg.floor == 0


def test_clipped_distance_floor():
    # Strong samples: every pattern past one flip is beyond dmax, so the floor is VMAX - L(h) - 16
    sums = [100, -100, 100, -100, 100, -100]
    msg, hd = chan_list(sums, 1, False, 64, 8, 40)
    assert hd == 0b010101
    # D_hd = 6 * 68^2 = 27744, one flip adds 12800, two flips pass dmax = 40960
    l_hd = ((40960 - 27744) * 104448) >> 24
    assert msg.entries[0] == (0b010101, 511)
    assert msg.floor == 511 - l_hd - 16
    single = ((40960 - 27744 - 12800) * 104448) >> 24
    assert msg.entries[1] == (0b010101 ^ 1, 511 - l_hd + single)
