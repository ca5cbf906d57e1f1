# List helpers: normalization, value order and mean
import numpy as np

from irbmodel.lists import Msg, mean, normalize, value_order


def test_normalize_shifts_top_to_vmax():
    msg = normalize([(3, 700), (4, 650), (9, -20)], 100, 511)
    assert msg.entries == [(3, 511), (4, 461), (9, 0)]
    assert msg.floor == 0
    assert len(msg) == 3


def test_normalize_negative_values():
    msg = normalize([(1, -40), (2, -45)], -300, 1023)
    assert msg.entries == [(1, 1023), (2, 1018)]
    assert msg.floor == 763


def test_normalize_explicit_top():
    msg = normalize([(5, 900), (6, 200)], 150, 511, top=900)
    assert msg.entries == [(5, 511), (6, 0)]
    assert msg.floor == 0


def test_value_order_ties_to_smaller_symbol():
    entries = [(9, 10), (4, 30), (7, 30), (2, 10), (1, 5)]
    assert value_order(entries) == [(4, 30), (7, 30), (2, 10), (9, 10), (1, 5)]


def test_mean_against_full_vector():
    rng = np.random.default_rng(3)
    for q in (64, 256):
        for _ in range(200):
            length = int(rng.integers(0, 25))
            symbols = rng.choice(q, length, replace=False)
            values = rng.integers(0, 1024, length)
            floor = int(rng.integers(0, 1024))
            msg = Msg([(int(s), int(v)) for s, v in zip(symbols, values)], floor)
            full = np.full(q, floor)
            full[symbols] = values
            assert mean(msg, q) == int(full.sum()) // q
            assert msg.vector(q) == list(full)


def test_mean_hand_worked():
    msg = Msg([(0, 511), (1, 400)], 7)
    # (511 + 400 + 62 * 7) / 64 = 1345 / 64 = 21.02
    assert mean(msg, 64) == 21
