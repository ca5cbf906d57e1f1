"""Channel lists: Algorithm 1 in integers, for BPSK and symbol-level demapping from 16- and 64-QAM."""

from .lists import Msg
from .params import (CHAN_AMP, CHAN_FLOOR_OFFSET, COUNT_MAX, MBITS, MOD_AMP, MOD_BITS, MOD_BPSK, NM, RECIP_FRAC,
                     RECIP_BITS, VMAX, dims)


def chan_par(p, dmax, k):
    """dmax_k and recip_k for count k, where dmax is the modulation's dmax_b in units of A_1^2."""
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


def chan_list_bpsk(sums, count, shortened, q, p, dmax):
    """The BPSK channel list by flip patterns, which chan_list reproduces for MOD_BPSK."""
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


# Symbol-level demapping

def gray(level):
    return level ^ (level >> 1)


def gray_level(label):
    """The level whose Gray label is label."""
    level = 0
    while label:
        level ^= label
        label >>= 1
    return level


def level_amp(level, b):
    """a_L, the level's amplitude in units of A_b."""
    return 2 * level - (1 << b) + 1


def nearest_level(y, count, mod):
    """Number of thresholds k A_b (2 j - 2^b) that y exceeds strictly, so a tie goes to the lower level."""
    b = MOD_BITS[mod]
    amp = count * MOD_AMP[mod]
    return sum(1 for j in range(1, 1 << b) if y > amp * (2 * j - (1 << b)))


def level_costs(y, count, mod):
    b = MOD_BITS[mod]
    amp = count * MOD_AMP[mod]
    return [(y - amp * level_amp(level, b)) ** 2 for level in range(1 << b)]


def hard_decision_mod(sums, count, shortened, q, mod=MOD_BPSK):
    """The channel hard decision: Gray label of the nearest level in every dimension, 0 when punctured or shortened."""
    if shortened or count == 0:
        return 0
    b = MOD_BITS[mod]
    return sum(gray(nearest_level(int(sums[d]), count, mod)) << (d * b) for d in range(dims(q, mod)))


class DimensionRanks:
    """Excess costs and level ranks of one symbol's dimensions, and the dimension order."""

    def __init__(self, sums, count, q, mod):
        self.b = MOD_BITS[mod]
        self.dims = dims(q, mod)
        self.nearest = []
        self.excess = []
        self.levels = []
        self.base = 0
        for d in range(self.dims):
            y = int(sums[d])
            costs = level_costs(y, count, mod)
            nearest = nearest_level(y, count, mod)
            excess = [c - costs[nearest] for c in costs]
            assert min(excess) == 0 and excess[nearest] == 0
            self.base += costs[nearest]
            self.nearest.append(nearest)
            self.excess.append(excess)
            self.levels.append(sorted(range(1 << self.b), key=lambda level: (excess[level], level)))
        self.rank = [{level: r for r, level in enumerate(order)} for order in self.levels]
        self.order = sorted(range(self.dims), key=lambda d: (self.excess[d][self.levels[d][1]], d))

    def hard(self):
        return sum(gray(level) << (d * self.b) for d, level in enumerate(self.nearest))

    def key(self, x):
        """(sum of excess costs, mixed-radix level-rank key) of candidate x."""
        mask = (1 << self.b) - 1
        total = 0
        ranks = 0
        for s, d in enumerate(self.order):
            level = gray_level((x >> (d * self.b)) & mask)
            total += self.excess[d][level]
            ranks += self.rank[d][level] << (self.b * s)
        return total, ranks


def merge_copies(copies, keep):
    """Merge lists sorted by total, ties to the lower copy, keeping the first `keep` entries."""
    heads = [0] * len(copies)
    merged = []
    while len(merged) < keep:
        best = None
        for c, copy in enumerate(copies):
            if heads[c] < len(copy) and (best is None or copy[heads[c]][0] < copies[best][heads[best]][0]):
                best = c
        if best is None:
            break
        merged.append(copies[best][heads[best]])
        heads[best] += 1
    return merged


def candidates(ranks, keep):
    """First `keep` candidates in key order, as (excess sum, symbol), built like the RTL merge network.

    Stage s merges 2^b copies of the running list, copy r taking the level of rank r in dimension dim(s).
    """
    field = (1 << ranks.b) - 1
    running = [(0, ranks.hard())]
    for d in ranks.order:
        shift = d * ranks.b
        copies = []
        for level in ranks.levels[d]:
            extra = ranks.excess[d][level]
            label = gray(level) << shift
            copies.append([(total + extra, (sym & ~(field << shift)) | label) for total, sym in running])
        running = merge_copies(copies, keep)
    return running


def chan_list(sums, count, shortened, q, p, dmax, mod=MOD_BPSK):
    """Channel list and hard decision of one symbol.

    sums holds one sum per dimension (m for BPSK, D for QAM) and dmax is the modulation's dmax_b.
    """
    nm = NM[q]
    vmax = VMAX[q]
    assert 0 <= count <= COUNT_MAX

    if shortened:
        return Msg([(0, vmax)], 0), 0
    if count == 0:
        return Msg([(sym, vmax) for sym in range(nm)], vmax), 0

    ranks = DimensionRanks(sums, count, q, mod)
    listed = candidates(ranks, nm + 1)
    dmax_k, recip_k = chan_par(p, dmax, count)
    values = [possibility(ranks.base + total, dmax_k, recip_k) for total, _ in listed]

    shift = vmax - values[0]
    entries = [(sym, value + shift) for (_, sym), value in zip(listed[:nm], values[:nm])]
    floor = max(values[nm] + shift - CHAN_FLOOR_OFFSET[q], 0)
    return Msg(entries, floor), ranks.hard()


def chan_list_sorted(sums, count, shortened, q, p, dmax, mod=MOD_BPSK):
    """The same list from a sort of all q candidates by the key, without the merge network."""
    nm = NM[q]
    vmax = VMAX[q]
    if shortened or count == 0:
        return chan_list(sums, count, shortened, q, p, dmax, mod)
    ranks = DimensionRanks(sums, count, q, mod)
    b = MOD_BITS[mod]
    order = sorted(range(q), key=ranks.key)[:nm + 1]
    dmax_k, recip_k = chan_par(p, dmax, count)
    distance = [min(sum(level_costs(int(sums[d]), count, mod)[gray_level((x >> (d * b)) & ((1 << b) - 1))]
                        for d in range(ranks.dims)), dmax_k) for x in order]
    values = [possibility(dist, dmax_k, recip_k) for dist in distance]
    shift = vmax - values[0]
    entries = [(x, v + shift) for x, v in zip(order[:nm], values[:nm])]
    return Msg(entries, max(values[nm] + shift - CHAN_FLOOR_OFFSET[q], 0)), order[0]
