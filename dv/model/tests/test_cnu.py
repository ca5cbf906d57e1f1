# Check node against exact max-sum where the list rules make it exact
import galois
import numpy as np
import pytest

from irbmodel.cnu import cnu, cnu_unscaled
from irbmodel.lists import Msg

VMAX = {64: 511, 256: 1023}
NM_OF = {64: 16, 256: 24}
FLOOR_OFFSET = {64: 8, 256: 16}


def max_sum(vectors, q):
    """Max-plus combination over field addition, normalized by VMAX per step."""
    field_class = galois.GF(q)
    elements = field_class.elements
    table = np.asarray(np.add.outer(elements, elements), dtype=int)
    result = np.asarray(vectors[0])
    for vector in vectors[1:]:
        vector = np.asarray(vector)
        combined = np.full(q, -10 ** 9)
        for x in range(q):
            np.maximum.at(combined, table[x], result[x] + vector)
        result = combined - VMAX[q]
    return result


def reached(lists, q):
    """Symbols that a sum of one listed symbol per list can give."""
    symbols = {0}
    for msg in lists:
        symbols = {x ^ y for x in symbols for y in msg.symbols()}
    return symbols


def offset_floor(exact, listed, q):
    """Exact values for the listed symbols, the rest lifted to the smallest listed value less the offset."""
    floor = min(exact[x] for x in listed) - FLOOR_OFFSET[q]
    return [int(v) if x in listed else max(floor, int(v)) for x, v in enumerate(exact)]


def scaled(vector, q, scale):
    vmax = VMAX[q]
    return [vmax - (((vmax - int(v)) * scale) >> 5) for v in vector]


def short_list(rng, q, length):
    vmax = VMAX[q]
    symbols = rng.choice(q, length, replace=False)
    values = [vmax] + sorted(rng.integers(vmax // 2, vmax + 1, length - 1).tolist(), reverse=True)
    floor = int(rng.integers(0, min(values) + 1))
    return Msg([(int(s), int(v)) for s, v in zip(symbols, values)], floor)


@pytest.mark.parametrize("q", [64, 256])
def test_dc3_short_lists_exact(q):
    # Lists of at most two entries: the four bubbles and n_m + 2 steps reach every pair
    rng = np.random.default_rng(300 + q)
    for trial in range(60):
        lists = [short_list(rng, q, int(rng.integers(1, 3))) for _ in range(3)]
        scale = [29, 32, 16, 0][trial % 4]
        outs = cnu(lists, q, scale)
        for k in range(3):
            others = [lists[i] for i in range(3) if i != k]
            exact = max_sum([msg.vector(q) for msg in others], q)
            expected = scaled(offset_floor(exact, reached(others, q), q), q, scale)
            assert outs[k].vector(q) == expected


@pytest.mark.parametrize("dc", [4, 5, 6, 8])
def test_one_entry_lists_exact(dc):
    rng = np.random.default_rng(dc)
    q = 64
    for _ in range(10):
        lists = [short_list(rng, q, 1) for _ in range(dc)]
        outs = cnu(lists, q, 29)
        for k in range(dc):
            others = [lists[i] for i in range(dc) if i != k]
            exact = max_sum([msg.vector(q) for msg in others], q)
            assert outs[k].vector(q) == scaled(offset_floor(exact, reached(others, q), q), q, 29)
            assert len(outs[k]) == 1


def test_levels():
    lists = [Msg([(i, 511)], 0) for i in range(5)]
    assert [node.level for node in cnu_unscaled(lists, 64)] == [2, 2, 1, 2, 2]
    lists = [Msg([(i, 511)], 0) for i in range(3)]
    assert [node.level for node in cnu_unscaled(lists, 64)] == [0, 0, 0]


def test_dc3_wiring():
    # O_0 = ECN(U_2, U_1), O_2 = ECN(U_0, U_1), O_1 = ECN(U_0, U_2): first output symbol shows the pairing
    lists = [Msg([(1, 511), (2, 500)], 0), Msg([(4, 511), (8, 500)], 0), Msg([(16, 511), (32, 500)], 0)]
    nodes = cnu_unscaled(lists, 64)
    assert nodes[0].msg.entries[:2] == [(20, 511), (24, 500)]
    assert nodes[2].msg.entries[:2] == [(5, 511), (9, 500)]
    assert nodes[1].msg.entries[:2] == [(17, 511), (33, 500)]


def test_scaling_hand_worked():
    lists = [Msg([(0, 511), (1, 411)], 11)] + [Msg([(0, 511)], 11)] * 2
    outs = cnu(lists, 64, 29)
    # (511 - 411) * 29 >> 5 = 90, and the floor 411 - 8 = 403 gives (108 * 29) >> 5 = 97
    assert outs[1].entries == [(0, 511), (1, 421)]
    assert outs[1].floor == 511 - 97


def line_merge(a, b, a_vis, b_vis, start, q):
    """Streaming ECN as a merge of four line queues, heads popped only once visible."""
    nm = NM_OF[q]
    la, lb = len(a), len(b)
    lines = [
        [(0, j) for j in range(lb)],
        [(1, j) for j in range(lb)] if la > 1 else [],
        [(i, 0) for i in range(2, la)],
        [(i, 1) for i in range(2, la)] if lb > 1 else [],
    ]
    heads = [0, 0, 0, 0]
    base = max(a.entries[0][1] + b.bound_value(), a.bound_value() + b.entries[0][1])
    out, steps, seen = [], [], set()
    for step in range(start, start + nm + 2):
        offers = []
        for line in range(4):
            if heads[line] < len(lines[line]):
                i, j = lines[line][heads[line]]
                if a_vis[i] <= step and b_vis[j] <= step:
                    offers.append((-(a.entries[i][1] + b.entries[j][1]), line, i, j))
        if not offers:
            continue
        negative_sum, line, i, j = min(offers)
        heads[line] += 1
        sym = a.entries[i][0] ^ b.entries[j][0]
        if sym not in seen and len(out) < nm:
            seen.add(sym)
            out.append((sym, max(-negative_sum, base) - VMAX[q]))
            steps.append(step)
    bound = base - VMAX[q]
    floor = max(min(val for _, val in out) - FLOOR_OFFSET[q], bound)
    return Msg(out, floor, bound), steps


def reference_cnu(lists, q, scale, delay=4):
    dc = len(lists)
    nodes = {("U", k): (lists[k], [0] * len(lists[k])) for k in range(dc)}

    def run(name, first, second, level):
        (a, a_vis), (b, b_vis) = nodes[first], nodes[second]
        msg, steps = line_merge(a, b, a_vis, b_vis, 8 * level, q)
        nodes[name] = (msg, [s + delay for s in steps])

    # F_k at level k - 1, B_k at level dc - 2 - k
    run(("F", 1), ("U", 0), ("U", 1), 0)
    for k in range(2, dc - 1):
        run(("F", k), ("F", k - 1), ("U", k), k - 1)
    run(("B", dc - 2), ("U", dc - 1), ("U", dc - 2), 0)
    for k in range(dc - 3, 0, -1):
        run(("B", k), ("B", k + 1), ("U", k), dc - 2 - k)
    nodes[("F", 0)] = nodes[("U", 0)]
    nodes[("B", dc - 1)] = nodes[("U", dc - 1)]
    outs = [nodes[("B", 1)][0]]
    for k in range(1, dc - 1):
        level = 1 + max(k - 2, dc - 3 - k)
        run(("O", k), ("F", k - 1), ("B", k + 1), level)
        outs.append(nodes[("O", k)][0])
    outs.append(nodes[("F", dc - 2)][0])
    return [Msg([(s, v) for s, v in zip(o.symbols(), scaled(o.values(), q, scale))],
                scaled([o.floor], q, scale)[0]) for o in outs]


@pytest.mark.parametrize("q", [64, 256])
@pytest.mark.parametrize("dc", [3, 4, 5, 6, 8])
def test_streaming_network_against_line_merge(q, dc):
    # Few symbols, so duplicate drops delay entries and the lag decides what each ECN sees
    rng = np.random.default_rng(dc * 7 + q)
    vmax = VMAX[q]
    differs = 0
    for _ in range(100):
        lists = []
        for _ in range(dc):
            length = int(rng.integers(1, NM_OF[q] + 1))
            symbols = rng.choice(12, min(length, 12), replace=False)
            values = sorted(rng.integers(vmax - 60, vmax + 1, len(symbols)), reverse=True)
            values[0] = vmax
            lists.append(Msg([(int(s), int(v)) for s, v in zip(symbols, values)],
                             int(rng.integers(0, values[-1] + 1))))
        got = cnu(lists, q, 29)
        assert got == reference_cnu(lists, q, 29)
        differs += got != reference_cnu(lists, q, 29, delay=-1000)
    if dc >= 4:
        assert differs > 0
