"""Channel lists: Algorithm 1 in integers, with flip-pattern enumeration."""

from .lists import Msg
from .params import CHAN_AMP, CHAN_FLOOR_OFFSET, COUNT_MAX, MBITS, NM, RECIP_FRAC, RECIP_BITS, VMAX


def chan_par(p, dmax, k):
    if k == 0:
        return 0, 0
    dmax_k = k * k * dmax * CHAN_AMP * CHAN_AMP
    recip_k = ((1 << p) - 1) * (1 << RECIP_FRAC) // dmax_k
    assert recip_k < (1 << RECIP_BITS)
    return dmax_k, recip_k


def hard_decision(sums, m):
    return sum(1 << i for i in range(m) if sums[i] > 0)


def possibility(distance, dmax_k, recip_k):
    return ((dmax_k - min(distance, dmax_k)) * recip_k) >> RECIP_FRAC


def flip_patterns(cost, keep):
    """First `keep` flip patterns in (cost sum, rank mask) order, as (cost sum, bit mask).

    Built like the RTL merge network: stage r merges the running list with a copy
    that also flips the bit of rank r, ties going to the entry without it.
    """
    ranking = sorted(range(len(cost)), key=lambda i: (cost[i], i))
    patterns = [(0, 0)]
    for bit in ranking:
        flipped = [(total + cost[bit], mask | (1 << bit)) for total, mask in patterns]
        merged = []
        i = j = 0
        while len(merged) < keep and (i < len(patterns) or j < len(flipped)):
            if j == len(flipped) or (i < len(patterns) and patterns[i][0] <= flipped[j][0]):
                merged.append(patterns[i])
                i += 1
            else:
                merged.append(flipped[j])
                j += 1
        patterns = merged
    return patterns


def chan_list(sums, count, shortened, q, p, dmax):
    nm = NM[q]
    vmax = VMAX[q]
    m = MBITS[q]
    assert 0 <= count <= COUNT_MAX

    if shortened:
        return Msg([(0, vmax)], 0), 0
    if count == 0:
        return Msg([(sym, vmax) for sym in range(nm)], vmax), 0

    # Distances from the k-fold constellation
    hd = hard_decision(sums, m)
    amp = count * CHAN_AMP
    mags = [abs(int(sums[i])) for i in range(m)]
    d_hd = sum((mag - amp) ** 2 for mag in mags)
    cost = [4 * amp * mag for mag in mags]

    # Best nm patterns plus the floor pattern
    patterns = flip_patterns(cost, nm + 1)
    dmax_k, recip_k = chan_par(p, dmax, count)
    values = [possibility(d_hd + total, dmax_k, recip_k) for total, _ in patterns]

    shift = vmax - values[0]
    entries = [(hd ^ mask, value + shift) for (_, mask), value in zip(patterns[:nm], values[:nm])]
    floor = max(values[nm] + shift - CHAN_FLOOR_OFFSET[q], 0)
    return Msg(entries, floor), hd
