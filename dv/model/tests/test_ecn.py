# ECN against an L-shaped merge of its four lines, and a hand-worked streaming case
import numpy as np
import pytest

from irbmodel.ecn import ecn
from irbmodel.lists import Msg

NM = {64: 16, 256: 24}
VMAX = {64: 511, 256: 1023}
FLOOR_OFFSET = {64: 8, 256: 16}


def l_merge(a, b, q):
    """Merge the four lines as sorted sequences, ties to the lower line, then dedupe and cap."""
    la, lb = len(a), len(b)
    lines = [
        [(0, j) for j in range(lb)],
        [(1, j) for j in range(lb)] if la > 1 else [],
        [(i, 0) for i in range(2, la)],
        [(i, 1) for i in range(2, la)] if lb > 1 else [],
    ]
    candidates = []
    for line, cells in enumerate(lines):
        for position, (i, j) in enumerate(cells):
            candidates.append((-(a.entries[i][1] + b.entries[j][1]), line, position, i, j))
    candidates.sort()
    pops = candidates[: NM[q] + 2]

    base = max(a.entries[0][1] + b.bound_value(), a.bound_value() + b.entries[0][1])
    out = []
    seen = set()
    for negative_sum, _, _, i, j in pops:
        sym = a.entries[i][0] ^ b.entries[j][0]
        if sym in seen or len(out) == NM[q]:
            continue
        seen.add(sym)
        out.append((sym, max(-negative_sum, base) - VMAX[q]))
    bound = base - VMAX[q]
    floor = max(min(val for _, val in out) - FLOOR_OFFSET[q], bound)
    return out, floor, bound


def random_list(rng, q, length, symbol_range, all_equal=False):
    vmax = VMAX[q]
    symbols = rng.choice(symbol_range, length, replace=False)
    if all_equal:
        return Msg([(int(s), vmax) for s in sorted(symbols)], vmax)
    values = sorted(rng.integers(vmax // 3, vmax + 1, length), reverse=True)
    values[0] = vmax
    if rng.random() < 0.3 and length > 2:
        values[1] = values[2]
    floor = int(rng.integers(0, values[-1] + 1))
    return Msg([(int(s), int(v)) for s, v in zip(symbols, values)], floor)


@pytest.mark.parametrize("q", [64, 256])
def test_all_visible_against_l_merge(q):
    rng = np.random.default_rng(20 + q)
    nm = NM[q]
    for trial in range(400):
        # Small symbol ranges force duplicate outputs, lengths cover 1 to n_m
        symbol_range = [8, 16, 32, q][trial % 4]
        la = int(rng.integers(1, min(nm, symbol_range) + 1))
        lb = int(rng.integers(1, min(nm, symbol_range) + 1))
        a = random_list(rng, q, la, symbol_range, all_equal=trial % 17 == 0)
        b = random_list(rng, q, lb, symbol_range, all_equal=trial % 13 == 0)
        out, steps = ecn(a, b, q)
        entries, floor, bound = l_merge(a, b, q)
        assert out.entries == entries
        assert out.floor == floor
        assert out.bound == bound
        assert len(steps) == len(out)
        assert len(out) <= nm
        assert out.entries[0] == (a.entries[0][0] ^ b.entries[0][0], VMAX[q])


def test_one_entry_lists():
    a = Msg([(12, 511)], 300)
    b = Msg([(5, 511)], 420)
    out, steps = ecn(a, b, 64, start=16)
    assert out.entries == [(12 ^ 5, 511)]
    # The bound is 420, and the floor sits 8 below the one value
    assert out.bound == 420
    assert out.floor == 503
    assert steps == [16]


def test_one_entry_lists_gf256():
    a = Msg([(200, 1023)], 0)
    b = Msg([(17, 1023)], 0)
    out, _ = ecn(a, b, 256)
    assert out.entries == [(200 ^ 17, 1023)]
    assert out.bound == 0
    assert out.floor == 1007


def test_duplicates_in_one_round():
    # Bubbles 0 and 1 both offer symbol 1 in step 1, and symbol 0 comes back in step 3
    a = Msg([(0, 511), (1, 511)], 0)
    b = Msg([(0, 511), (1, 511)], 0)
    out, steps = ecn(a, b, 64)
    assert out.entries == [(0, 511), (1, 511)]
    assert steps == [0, 1]
    assert out.floor == 503


def test_all_equal_lists():
    a = Msg([(s, 511) for s in range(16)], 511)
    b = Msg([(s, 511) for s in range(16)], 511)
    out, _ = ecn(a, b, 64)
    # Row 0 gives symbols 0 to 15 in order, every later pop repeats one of them
    assert out.entries == [(s, 511) for s in range(16)]
    assert out.floor == 511


def test_output_cap():
    a = Msg([(s, 511 - s) for s in range(16)], 0)
    b = Msg([(16 * s, 511 - s) for s in range(4)], 0)
    out, steps = ecn(a, b, 64)
    assert len(out) == 16
    assert len(steps) == 16
    # The floor follows the smallest value, not the bound
    assert out.bound == 0
    assert out.floor == min(val for _, val in out.entries) - 8
    assert out.floor > out.bound


def test_bound_chains_through_levels():
    # A consumer uses the producer's bound, not the full list's floor
    a = Msg([(1, 511)], 100, bound=40)
    b = Msg([(2, 511)], 200)
    out, _ = ecn(a, b, 64)
    assert out.bound == max(511 + 200, 40 + 511) - 511
    assert out.floor == 503

    # A bound above the offset floor wins
    b = Msg([(2, 511)], 506)
    out, _ = ecn(a, b, 64)
    assert out.bound == 506
    assert out.floor == 506


def test_streaming_hand_worked():
    # Level 1 ECN (steps at global 8 to 25) with A arriving late from its producer
    a = Msg([(1, 511), (2, 500), (3, 490)], 300)
    b = Msg([(0, 511), (8, 505), (16, 300)], 200)
    out, steps = ecn(a, b, 64, a_vis=[4, 13, 14], b_vis=[0, 0, 0], start=8)
    # Row 0 drains first, A[1] shows at step 5 and A[2] at step 6.
    # Floor term max(511 + 200, 300 + 511) = 811 lifts (0, 2) and (1, 2) to 300.
    assert out.entries == [
        (1, 511), (9, 505), (17, 300),
        (2, 500), (10, 494), (3, 490), (11, 484), (18, 300),
    ]
    assert steps == [8, 9, 10, 13, 14, 15, 16, 17]
    assert out.floor == 300


def test_streaming_nothing_visible_at_end():
    # Entries that arrive after the last step are never popped
    a = Msg([(1, 511), (2, 500)], 0)
    b = Msg([(4, 511)], 0)
    out, steps = ecn(a, b, 64, a_vis=[0, 18], b_vis=[0], start=0)
    assert out.entries == [(5, 511)]
    assert steps == [0]
    out, steps = ecn(a, b, 64, a_vis=[0, 17], b_vis=[0], start=0)
    assert out.entries == [(5, 511), (6, 500)]
    assert steps == [0, 17]
