# VNU front and back on hand-worked cases
import galois
import numpy as np
import pytest

from irbmodel.lists import Msg
from irbmodel.vnu import vnu_back, vnu_front

GF64 = galois.GF(64)


def gmul(a, b):
    return int(GF64(a) * GF64(b))


POST = Msg([(5, 511), (9, 500), (3, 480), (7, 110)], 100)
OLD = Msg([(9, 40), (3, 10), (20, 511)], 5)


def test_front_extrinsic_and_order():
    # Raw extrinsic 506, 460, 470, 105 with floor 95, shifted up by 5
    _, ext = vnu_front(POST, OLD, 1, 64, 8)
    assert ext.entries == [(5, 511), (3, 475), (9, 465), (7, 110)]
    assert ext.floor == 100


@pytest.mark.parametrize("offset, kept", [(8, 4), (7, 3)])
def test_front_mu_boundary(offset, kept):
    # Mean (511 + 475 + 465 + 110 + 60 * 100) >> 6 = 118, so c = 8 keeps 110 and c = 7 drops it
    h = 37
    trunc, ext = vnu_front(POST, OLD, h, 64, offset)
    expected = [(gmul(h, x), v) for x, v in ext.entries[:kept]]
    assert trunc.entries == expected
    assert trunc.floor == 100


def test_front_extrinsic_floor_clamp():
    # 7 drops to 110 - 50 = 60, below the raw floor 95, so it takes the floor
    old = Msg([(7, 50), (9, 40), (3, 10)], 5)
    _, ext = vnu_front(POST, old, 1, 64, 8)
    assert ext.entries == [(5, 511), (3, 475), (9, 465), (7, 100)]
    assert ext.floor == 100


def test_front_empty_old_message():
    post = Msg([(4, 511), (2, 300), (6, 300)], 250)
    trunc, ext = vnu_front(post, None, 1, 64, 3)
    assert ext.entries == [(4, 511), (2, 300), (6, 300)]
    assert ext.floor == 250
    # mean (1111 + 61 * 250) >> 6 = 255, mu 252
    assert trunc.entries == [(4, 511), (2, 300), (6, 300)]


@pytest.mark.parametrize("offset, length", [(0, 1), (1, 3)])
def test_front_one_entry_list(offset, length):
    # Mean (511 + 400 + 400 + 61 * 400) >> 6 = 401, so c = 0 leaves only the maximum
    post = Msg([(1, 511), (2, 400), (3, 400)], 400)
    h = 5
    trunc, _ = vnu_front(post, Msg([], 0), h, 64, offset)
    assert len(trunc) == length
    assert trunc.entries[0] == (gmul(h, 1), 511)
    assert trunc.floor == 400


def test_back_merge():
    ext = Msg([(5, 511), (3, 475), (9, 465), (7, 110)], 100)
    h = 23
    hinv = int(GF64(h) ** -1)
    cnu_out = Msg([(gmul(h, 3), 511), (gmul(h, 12), 480), (gmul(h, 5), 470)], 430)
    post, new_msg, dec = vnu_back(ext, cnu_out, hinv, 64)
    assert new_msg.entries == [(3, 511), (12, 480), (5, 470)]
    assert new_msg.floor == 430
    # Union 3: 986, 5: 981, 9: 895, 12: 580, 7: 540, floor 530, shifted by -475
    assert post.entries == [(3, 511), (5, 506), (9, 420), (12, 105), (7, 65)]
    assert post.floor == 55
    assert dec == 3


def test_back_clamps_at_zero():
    ext = Msg([(1, 511), (2, 0)], 0)
    post, _, dec = vnu_back(ext, Msg([(1, 511)], 0), 1, 64)
    assert post.entries == [(1, 511), (2, 0)]
    assert post.floor == 0
    assert dec == 1


def test_back_all_equal_decides_zero():
    ext = Msg([(s, 511) for s in range(5, 21)], 511)
    post, _, dec = vnu_back(ext, Msg([(7, 511)], 511), 1, 64)
    assert post.floor == 511
    assert post.entries[0] == (5, 511)
    assert dec == 0


def test_back_cap_against_full_vector():
    rng = np.random.default_rng(11)
    for q, nm, vmax in ((64, 16, 511), (256, 24, 1023)):
        field_class = galois.GF(q)
        for _ in range(50):
            e_syms = rng.choice(q, nm, replace=False)
            e_vals = sorted(rng.integers(0, vmax, nm), reverse=True)
            e_vals[0] = vmax
            ext = Msg([(int(s), int(v)) for s, v in zip(e_syms, e_vals)], int(min(e_vals) // 2))
            o_syms = rng.choice(q, int(rng.integers(1, nm + 1)), replace=False)
            o_vals = sorted(rng.integers(0, vmax, len(o_syms)), reverse=True)
            out = Msg([(int(s), int(v)) for s, v in zip(o_syms, o_vals)], int(min(o_vals) // 3))
            hinv = int(rng.integers(1, q))
            post, new_msg, dec = vnu_back(ext, out, hinv, q)

            # Sum of full vectors, new message moved back by h^-1
            full = np.full(q, ext.floor + out.floor)
            listed = set()
            for x, v in ext.entries:
                full[x] = v + out.floor
                listed.add(x)
            for y, v in out.entries:
                x = int(field_class(hinv) * field_class(y))
                full[x] = v + dict(ext.entries).get(x, ext.floor)
                listed.add(x)
            order = sorted(listed, key=lambda x: (-full[x], x))[:nm]
            top = full[order[0]]
            assert post.entries == [(x, max(int(full[x] - top + vmax), 0)) for x in order]
            assert post.floor == max(int(ext.floor + out.floor - top + vmax), 0)
            assert dec == (0 if post.floor == vmax else order[0])
