# Modulations, QAM sample packing and an independent QAM channel list for the unit testbenches
import random
from fractions import Fraction

import irb_unit
from irb_unit import COUNT_W, MBITS, NM, VMAX

BPSK, QAM16, QAM64 = 0, 1, 2
MOD_NAME = {BPSK: "BPSK", QAM16: "16-QAM", QAM64: "64-QAM"}
MOD_BITS = {BPSK: 1, QAM16: 2, QAM64: 3}
MOD_AMP = {BPSK: 32, QAM16: 24, QAM64: 12}
QSUM_W = 12
QSUM_MIN, QSUM_MAX = -2048, 2047
VAL_BITS = {64: 9, 256: 10}
CHAN_FLOOR_OFFSET = {64: 16, 256: 32}
DMAX_LIMIT = 145


def mods_of(q):
    """Modulations a field takes: 64-QAM does not divide GF(256)'s eight bits."""
    return [mod for mod in (BPSK, QAM16, QAM64) if MBITS[q] % MOD_BITS[mod] == 0]


def dims(q, mod):
    return MBITS[q] // MOD_BITS[mod]


def params_ok(q, p, dmax):
    """The loader's PARAMS rule for one dmax."""
    return 1 <= p <= VAL_BITS[q] and 1 <= dmax <= DMAX_LIMIT and (1 << p) - 1 < 32 * dmax


def random_params(rng, q):
    """A (p, dmax) pair that the loader accepts, often at an end of its range."""
    while True:
        p = rng.choice([VAL_BITS[q], VAL_BITS[q] - 1, 8, 1, rng.randint(1, VAL_BITS[q])])
        low = ((1 << p) - 1) // 32 + 1
        dmax = rng.choice([low, DMAX_LIMIT, rng.randint(low, DMAX_LIMIT), 40, 70])
        if params_ok(q, p, dmax):
            return p, dmax


# Samples as irb_pkg::sym_samples_t: shortened flag, count, then the flat sum vector

def pack_samples(sums, count, shortened, mod):
    """BPSK sums are 10 bits at 10 i; a QAM sum d is 12 bits at 12 d of the flat vector."""
    if mod == BPSK:
        return irb_unit.pack_samples(list(sums) + [0] * (irb_unit.MBITS_MAX - len(sums)), count, shortened)
    word = int(bool(shortened)) | ((count & ((1 << COUNT_W) - 1)) << 1)
    for d, s in enumerate(sums):
        assert QSUM_MIN <= s <= QSUM_MAX, s
        word |= (s & ((1 << QSUM_W) - 1)) << (1 + COUNT_W + QSUM_W * d)
    return word


def unpack_samples(word, q, mod):
    """(sums, count, shortened) of a sym_samples_t word read with the modulation's layout."""
    shortened = word & 1
    count = (word >> 1) & ((1 << COUNT_W) - 1)
    width = irb_unit.SUM_W if mod == BPSK else QSUM_W
    sums = []
    for d in range(dims(q, mod)):
        raw = (word >> (1 + COUNT_W + width * d)) & ((1 << width) - 1)
        sums.append(raw - (1 << width) if raw >> (width - 1) else raw)
    return sums, count, shortened


def unused_sum_bits(word, q, mod):
    """The flat sum vector's bits above the last sum of the modulation."""
    width = irb_unit.SUM_W if mod == BPSK else QSUM_W
    low = 1 + COUNT_W + width * dims(q, mod)
    top = 1 + COUNT_W + irb_unit.MBITS_MAX * irb_unit.SUM_W
    return (word >> low) & ((1 << (top - low)) - 1)


# Direct evaluation from the specification, independent of the model

def gray(level):
    return level ^ (level >> 1)


def direct_list(sums, count, shortened, q, mod, p, dmax):
    """Sorts all q symbols by the key of Symbol-level demapping; returns (entries, floor), hd."""
    nm, vmax, b, amp = NM[q], VMAX[q], MOD_BITS[mod], MOD_AMP[mod]
    n_dims = dims(q, mod)
    if shortened:
        return ([(0, vmax)], 0), 0
    if count == 0:
        return ([(x, vmax) for x in range(nm)], vmax), 0

    levels = range(1 << b)
    level_of = {gray(level): level for level in levels}

    def cost(d, level):
        return (sums[d] - count * amp * (2 * level - (1 << b) + 1)) ** 2

    nearest = [sum(1 for j in range(1, 1 << b) if sums[d] > count * amp * (2 * j - (1 << b))) for d in range(n_dims)]
    for d in range(n_dims):
        least = min(cost(d, level) for level in levels)
        assert cost(d, nearest[d]) == least and all(cost(d, level) > least for level in range(nearest[d])), (
            f"threshold rule and least cost disagree in dimension {d} of {sums}")
    excess = [[cost(d, level) - cost(d, nearest[d]) for level in levels] for d in range(n_dims)]
    rank = [{level: r for r, level in enumerate(sorted(levels, key=lambda lv: (excess[d][lv], lv)))}
            for d in range(n_dims)]
    second = [sorted(excess[d])[1] for d in range(n_dims)]
    dim_order = sorted(range(n_dims), key=lambda d: (second[d], d))
    hd = sum(gray(nearest[d]) << (d * b) for d in range(n_dims))

    def level(x, d):
        return level_of[(x >> (d * b)) & ((1 << b) - 1)]

    def key(x):
        return (sum(excess[d][level(x, d)] for d in range(n_dims)),
                sum(rank[d][level(x, d)] << (b * s) for s, d in enumerate(dim_order)))

    dmax_k = count * count * dmax * 1024
    recip = int(Fraction(((1 << p) - 1) << 24, dmax_k))

    def possibility(x):
        distance = min(sum(cost(d, level(x, d)) for d in range(n_dims)), dmax_k)
        return ((dmax_k - distance) * recip) >> 24

    order = sorted(range(q), key=key)[:nm + 1]
    assert order[0] == hd
    values = [possibility(x) for x in order]
    shift = vmax - values[0]
    floor = max(values[nm] + shift - CHAN_FLOOR_OFFSET[q], 0)
    return ([(x, v + shift) for x, v in zip(order[:nm], values[:nm])], floor), hd


# Stimulus

QAM_KINDS = ("noisy", "noisy", "noisy", "zero", "threshold", "near_threshold", "equal_dims", "mirrored",
             "extreme", "weak", "punctured", "shortened")


def transmitted_sum(rng, level, count, mod, sigma):
    b, amp = MOD_BITS[mod], MOD_AMP[mod]
    total = 0
    for _ in range(count):
        total += max(-128, min(127, round((2 * level - (1 << b) + 1) * amp + rng.gauss(0, sigma))))
    return total


def threshold(count, mod, j):
    return count * MOD_AMP[mod] * (2 * j - (1 << MOD_BITS[mod]))


def qam_sums(rng, kind, q, mod, count):
    """D sums of one symbol of the given kind; count is the symbol's receive count."""
    n_dims, b = dims(q, mod), MOD_BITS[mod]
    k = max(count, 1)

    def clip(value):
        return max(QSUM_MIN, min(QSUM_MAX, value))

    if kind == "noisy":
        sigma = rng.choice([4, 10, 20, 35])
        return [clip(transmitted_sum(rng, rng.randrange(1 << b), k, mod, sigma)) for _ in range(n_dims)]
    if kind == "zero":
        return [0] * n_dims
    if kind == "threshold":
        # Exactly on a threshold in most dimensions: two levels tie there
        return [threshold(k, mod, rng.randint(1, (1 << b) - 1)) if rng.random() < 0.8
                else rng.randrange(-127 * k, 128 * k) for _ in range(n_dims)]
    if kind == "near_threshold":
        return [clip(threshold(k, mod, rng.randint(1, (1 << b) - 1)) + rng.choice([-2, -1, 1, 2]))
                for _ in range(n_dims)]
    if kind == "equal_dims":
        value = rng.choice([0, threshold(k, mod, rng.randint(1, (1 << b) - 1)), rng.randrange(-127 * k, 128 * k)])
        return [value] * n_dims
    if kind == "mirrored":
        # Mirror images cost the same, so dimensions tie on their excess costs
        value = rng.randrange(-127 * k, 128 * k)
        return [value if d % 2 == 0 else -value for d in range(n_dims)]
    if kind == "extreme":
        return [rng.choice([QSUM_MIN, QSUM_MAX, QSUM_MIN + 1, -1905, 1905, rng.randrange(QSUM_MIN, QSUM_MAX + 1)])
                for _ in range(n_dims)]
    if kind == "weak":
        return [rng.choice([-3, -1, 0, 1, 2]) for _ in range(n_dims)]
    return [rng.randrange(QSUM_MIN, QSUM_MAX + 1) for _ in range(n_dims)]


def qam_symbol(rng, q, mod, kind, count=None):
    """One symbol of a modulation as a dict: q, mod, sums, count, shortened, p, dmax."""
    shortened = kind == "shortened"
    if count is None:
        count = 0 if kind == "punctured" else (15 if kind == "weak" else rng.randint(1, 15))
    if kind == "punctured":
        count = 0
    sums = qam_sums(rng, kind, q, mod, count)
    p, dmax = random_params(rng, q)
    return dict(q=q, mod=mod, sums=sums, count=count, shortened=shortened, p=p, dmax=dmax)


def every_count_symbols(rng, q, mod, per_count):
    """per_count symbols of each count 0 to 15 of the kinds in turn, then a shortened symbol per count."""
    items = []
    kinds = [kind for kind in QAM_KINDS if kind not in ("punctured", "shortened")]
    for count in range(16):
        for n in range(per_count):
            kind = kinds[(count + n) % len(kinds)]
            items.append(qam_symbol(rng, q, mod, kind, count))
        item = qam_symbol(rng, q, mod, "shortened", count)
        items.append(item)
    rng.shuffle(items)
    return items


def seeded(seed):
    return random.Random(seed)

