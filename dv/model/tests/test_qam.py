# Symbol-level demapping from 16- and 64-QAM against brute force and the specification's examples
import math
from fractions import Fraction

import numpy as np
import pytest

from irbmodel.chan import (chan_list, chan_list_bpsk, chan_list_sorted, chan_par, hard_decision, hard_decision_mod,
                           nearest_level)
from irbmodel.params import MBITS, NM, VMAX

BPSK, QAM16, QAM64 = 0, 1, 2
BITS = {BPSK: 1, QAM16: 2, QAM64: 3}
AMP = {BPSK: 32, QAM16: 24, QAM64: 12}
FLOOR_OFFSET = {64: 16, 256: 32}
CASES = [(64, BPSK), (64, QAM16), (64, QAM64), (256, BPSK), (256, QAM16)]


def dims(q, mod):
    return MBITS[q] // BITS[mod]


def levels(mod):
    """Sample amplitude and Gray label of every level, lowest first."""
    b = BITS[mod]
    return [((2 * level - 2 ** b + 1) * AMP[mod], level ^ (level >> 1)) for level in range(2 ** b)]


def independent_list(sums, k, q, p, dmax, mod):
    """Every candidate's levels, costs and key written out directly, then sorted."""
    b = BITS[mod]
    D = dims(q, mod)
    table = levels(mod)
    label_to_level = {label: level for level, (_, label) in enumerate(table)}
    cost = [[(sums[d] - k * amp) ** 2 for amp, _ in table] for d in range(D)]
    best = [min(range(2 ** b), key=lambda level: (cost[d][level], level)) for d in range(D)]
    excess = [[c - cost[d][best[d]] for c in cost[d]] for d in range(D)]
    rank = [{level: r for r, level in enumerate(sorted(range(2 ** b), key=lambda lv: (excess[d][lv], lv)))}
            for d in range(D)]
    rank1 = [next(level for level in range(2 ** b) if rank[d][level] == 1) for d in range(D)]
    order = sorted(range(D), key=lambda d: (excess[d][rank1[d]], d))

    def of(x):
        return [label_to_level[(x >> (d * b)) & (2 ** b - 1)] for d in range(D)]

    def key(x):
        lv = of(x)
        return (sum(excess[d][lv[d]] for d in range(D)),
                sum(rank[d][lv[d]] * 2 ** (b * s) for s, d in enumerate(order)))

    dmax_k = k * k * dmax * 1024
    recip = math.floor(Fraction((2 ** p - 1) * 2 ** 24, dmax_k))
    chosen = sorted(range(q), key=key)[:NM[q] + 1]
    values = [((dmax_k - min(sum(cost[d][of(x)[d]] for d in range(D)), dmax_k)) * recip) >> 24 for x in chosen]
    shift = VMAX[q] - values[0]
    hard = sum((best[d] ^ (best[d] >> 1)) << (d * b) for d in range(D))
    entries = [(x, v + shift) for x, v in zip(chosen, values)]
    return entries[:NM[q]], max(entries[NM[q]][1] - FLOOR_OFFSET[q], 0), hard


def thresholds(mod, k):
    b = BITS[mod]
    return [k * AMP[mod] * (2 * j - 2 ** b) for j in range(1, 2 ** b)]


def tie_sums(rng, q, mod, k):
    """Sums on thresholds, on levels, at zero or of equal magnitude, so that keys tie."""
    D = dims(q, mod)
    choice = rng.integers(0, 4)
    points = thresholds(mod, k) + [k * amp for amp, _ in levels(mod)] + [0]
    if choice == 0:
        return [0] * D
    if choice == 1:
        return [int(x) for x in rng.choice(thresholds(mod, k), D)]
    if choice == 2:
        return [int(x) for x in rng.choice(points, D)]
    magnitude = int(rng.integers(0, 2048))
    return [int(s) * magnitude for s in rng.choice([-1, 1], D)]


def random_sums(rng, q, mod, k):
    D = dims(q, mod)
    if mod == BPSK:
        return [int(x) for x in rng.integers(-512, 512, D)]
    spread = min(2047, k * 127)
    return [int(x) for x in rng.integers(-spread, spread + 1, D)]


def check_one(sums, k, q, mod, p, dmax):
    msg, hard = chan_list(sums, k, False, q, p, dmax, mod)
    sorted_msg, sorted_hard = chan_list_sorted(sums, k, False, q, p, dmax, mod)
    entries, floor, want_hard = independent_list(sums, k, q, p, dmax, mod)
    context = f"sums {sums} count {k} mod {mod} q {q}"
    assert hard == want_hard == sorted_hard, context
    assert hard == hard_decision_mod(sums, k, False, q, mod), context
    assert msg.entries == sorted_msg.entries == entries, context
    assert msg.floor == sorted_msg.floor == floor, context
    assert len(msg.entries) == NM[q] and msg.entries[0] == (hard, VMAX[q])


@pytest.mark.parametrize("q,mod", CASES)
def test_merge_network_matches_sorted_keys(q, mod):
    rng = np.random.default_rng(7 + 10 * q + mod)
    p, dmax = (8, 40) if q == 64 else (9, 70)
    for trial in range(60):
        k = int(rng.integers(1, 16)) if trial % 3 else 1
        sums = tie_sums(rng, q, mod, k) if trial % 2 else random_sums(rng, q, mod, k)
        check_one(sums, k, q, mod, p, dmax)


@pytest.mark.parametrize("q,mod", CASES)
def test_small_dmax_clips(q, mod):
    rng = np.random.default_rng(50 + q + mod)
    for trial in range(20):
        k = int(rng.integers(1, 16))
        dmax = int(rng.integers(1, 146))
        p = int(rng.integers(1, 4))
        sums = random_sums(rng, q, mod, k)
        check_one(sums, k, q, mod, p, dmax)


@pytest.mark.parametrize("q", [64, 256])
def test_bpsk_equals_flip_patterns(q):
    rng = np.random.default_rng(300 + q)
    p, dmax = (8, 40) if q == 64 else (9, 70)
    for trial in range(300):
        k = int(rng.integers(0, 16))
        shortened = trial % 50 == 0
        if trial % 2:
            sums = [int(x) for x in rng.choice([-40, -8, -1, 0, 1, 8, 40], MBITS[q])]
        else:
            sums = [int(x) for x in rng.integers(-512, 512, MBITS[q])]
        new, new_hard = chan_list(sums, k, shortened, q, p, dmax, BPSK)
        old, old_hard = chan_list_bpsk(sums, k, shortened, q, p, dmax)
        assert (new.entries, new.floor, new_hard) == (old.entries, old.floor, old_hard)
        if k and not shortened:
            assert new_hard == hard_decision(sums, MBITS[q])


def test_nearest_level_thresholds():
    # 16-QAM, k = 1: thresholds -48, 0, +48, and a sample on one goes to the lower level
    assert [nearest_level(y, 1, QAM16) for y in (-49, -48, -47, 0, 1, 48, 49)] == [0, 0, 1, 1, 2, 2, 3]
    # 64-QAM, k = 2: thresholds 24 (2j - 8) for j = 1..7
    assert [nearest_level(y, 2, QAM64) for y in (-145, -144, -143, 0, 1, 144, 145)] == [0, 0, 1, 3, 4, 6, 7]
    assert [nearest_level(y, 3, BPSK) for y in (-1, 0, 1)] == [0, 0, 1]


def test_hard_decision_examples():
    # 16-QAM labels 00, 01, 11, 10 on levels -72, -24, +24, +72
    assert hard_decision_mod([-72, -24, 24], 1, False, 64, QAM16) == 0b11_01_00
    assert hard_decision_mod([72, 0, -2048], 1, False, 64, QAM16) == 0b00_01_10
    # 64-QAM: level 5 (+36) has label 7, level 7 (+84) has label 4
    assert hard_decision_mod([36, 84], 1, False, 64, QAM64) == (4 << 3) | 7
    assert hard_decision_mod([36, 84], 0, False, 64, QAM64) == 0
    assert hard_decision_mod([36, 84], 3, True, 64, QAM64) == 0


@pytest.mark.parametrize("q,mod", CASES)
def test_punctured_and_shortened(q, mod):
    D = dims(q, mod)
    msg, hard = chan_list([100] * D, 0, False, q, 8, 40, mod)
    assert msg.entries == [(sym, VMAX[q]) for sym in range(NM[q])] and msg.floor == VMAX[q] and hard == 0
    msg, hard = chan_list([100] * D, 7, True, q, 8, 40, mod)
    assert msg.entries == [(0, VMAX[q])] and msg.floor == 0 and hard == 0


def test_two_level_example():
    # 64-QAM on GF(64), k = 1, both sums on the level +12 (L = 4, label 6): the hard decision is 6 | 6 << 3.
    # Levels 3 (-12, label 2) and 5 (+36, label 7) both cost 576 more, so they rank 1 and 2 by level, and
    # the four candidates at 576 take dimension 0's rank 1 and 2 before dimension 1's.
    msg, hard = chan_list([12, 12], 1, False, 64, 8, 40, QAM64)
    assert hard == 0o66
    assert [sym for sym, _ in msg.entries[:5]] == [0o66, 0o62, 0o67, 0o26, 0o76]
    dmax_k, recip = chan_par(8, 40, 1)
    assert msg.entries[1][1] == VMAX[64] - (((dmax_k * recip) >> 24) - (((dmax_k - 576) * recip) >> 24))


def test_chan_par_fits_for_every_allowed_dmax():
    # Every dmax_b the loader's PARAMS rule accepts keeps recip_k in 19 bits and dmax_k in 25 bits
    largest = {}
    for p in range(1, 11):
        for dmax in range(1, 146):
            if (1 << p) - 1 >= 32 * dmax:
                continue
            for k in (1, 15):
                dmax_k, recip = chan_par(p, dmax, k)
                assert dmax_k == k * k * dmax * 1024 and dmax_k < 1 << 25
                assert 0 <= recip < 1 << 19 and recip == ((1 << p) - 1) * (1 << 24) // dmax_k
                largest[p] = max(largest.get(p, 0), recip)
    assert largest[8] == chan_par(8, 8, 1)[1] == 522_240
    assert largest[9] == chan_par(9, 16, 1)[1] == 523_264
    assert largest[10] == chan_par(10, 32, 1)[1] == 523_776
