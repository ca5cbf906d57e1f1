"""Floating-point QSPA with flooding, the accuracy reference."""

from functools import lru_cache

import numpy as np

from .gf import mul_table
from .params import MBITS, MOD_AMP, MOD_BITS, MOD_BPSK, dims

PROB_MIN = 1e-30


@lru_cache(maxsize=None)
def sylvester(size):
    bits = np.arange(size)
    parity = np.bitwise_count(bits[:, None] & bits[None, :]) & 1
    return 1.0 - 2.0 * parity


def walsh_hadamard(x):
    """Unnormalized transform over the last axis, whose length is a power of two.

    The transform of size q = a b is done as one of size b on the low bits and
    one of size a on the high bits, each as a single matrix product.
    """
    q = x.shape[-1]
    lead = x.shape[:-1]
    a = 1 << ((q.bit_length() - 1) // 2)
    b = q // a
    y = np.asarray(x, dtype=float).reshape(-1, b) @ sylvester(b)
    y = y.reshape(-1, a, b).swapaxes(1, 2).reshape(-1, a) @ sylvester(a)
    return y.reshape(-1, b, a).swapaxes(1, 2).reshape(*lead, q)


def symbol_bits(q):
    m = MBITS[q]
    return ((np.arange(q)[:, None] >> np.arange(m)) & 1).astype(float)


@lru_cache(maxsize=None)
def symbol_levels(q, mod):
    """Amplitude a_L of every symbol's level in every dimension, shape (q, D)."""
    b = MOD_BITS[mod]
    gray_to_level = np.zeros(1 << b, dtype=int)
    for level in range(1 << b):
        gray_to_level[level ^ (level >> 1)] = level
    labels = (np.arange(q)[:, None] >> (b * np.arange(dims(q, mod)))) & ((1 << b) - 1)
    return (2.0 * gray_to_level[labels] - (1 << b) + 1)


def channel_llr(q, sym_samples, sigma2, mod=MOD_BPSK):
    """Per-symbol log-likelihoods from the summed 8-bit samples, shape (N, q).

    A dimension's sum Y over k receptions is Gaussian around k a_L with
    variance k sigma2 (in units of A_b), so every level has the exact
    log-likelihood (Y a_L - k a_L^2 / 2) / sigma2 up to a constant, and a
    symbol takes the sum over its dimensions. For BPSK this is the bit LLR
    2 * sum / (CHAN_AMP * sigma2) on each bit, whatever k is. Shortened symbols
    are pinned to zero and punctured ones (k = 0) are flat.
    """
    amps = symbol_levels(q, mod)
    llr = np.zeros((len(sym_samples), q))
    for j, (sums, count, shortened) in enumerate(sym_samples):
        if shortened:
            llr[j] = -np.inf
            llr[j, 0] = 0.0
        elif count:
            y = np.asarray(sums, dtype=float) / MOD_AMP[mod]
            if mod == MOD_BPSK:
                llr[j] = amps @ y / sigma2
            else:
                llr[j] = (amps @ y - 0.5 * count * (amps ** 2).sum(axis=1)) / sigma2
    return llr


class Graph:
    """Edge layout of a table, with rows padded to the largest row weight."""

    def __init__(self, table):
        q = table.q
        self.q = q
        self.n = table.n
        dc = max(len(row.cols) for row in table.rows)
        cols, h = [], []
        slot = []
        for r, row in enumerate(table.rows):
            for lane, (col, coeff) in enumerate(zip(row.cols, row.h)):
                cols.append(col)
                h.append(coeff)
                slot.append(r * dc + lane)
        self.dc = dc
        self.m = len(table.rows)
        self.cols = np.array(cols)
        self.slot = np.array(slot)
        product = np.array(mul_table(q))
        self.perm = product[np.array(h)]
        self.unperm = np.argsort(self.perm, axis=1)

        # Column sums of edge messages as one matrix product
        self.incidence = np.zeros((self.n, len(cols)))
        self.incidence[self.cols, np.arange(len(cols))] = 1.0


def check_update(graph, prob):
    """Check-to-variable probabilities (frames, edges, q) from variable-to-check ones."""
    nf, ne, q = prob.shape

    # Permute into the check domain, where symbol h * x takes x's probability
    u = np.take_along_axis(prob, graph.unperm[None], axis=2)

    # Leave-one-out products of the spectra, by prefix and suffix
    spectra = np.ones((nf, graph.m * graph.dc, q))
    spectra[:, graph.slot] = walsh_hadamard(u)
    spectra = spectra.reshape(nf, graph.m, graph.dc, q)
    prefix = np.ones_like(spectra)
    suffix = np.ones_like(spectra)
    for lane in range(1, graph.dc):
        prefix[:, :, lane] = prefix[:, :, lane - 1] * spectra[:, :, lane - 1]
        back = graph.dc - 1 - lane
        suffix[:, :, back] = suffix[:, :, back + 1] * spectra[:, :, back + 1]
    out = (prefix * suffix).reshape(nf, graph.m * graph.dc, q)[:, graph.slot]

    # Rounding can leave tiny negative probabilities
    out = walsh_hadamard(out) / q
    out = np.maximum(out, PROB_MIN)
    out /= out.sum(axis=2, keepdims=True)

    # Back to the variable domain
    return np.take_along_axis(out, graph.perm[None], axis=2)


def syndrome_zero(graph, hard):
    """Per frame, whether every row is satisfied by the decisions (frames, N)."""
    nf = hard.shape[0]
    products = graph.perm[np.arange(len(graph.cols))[None], hard[:, graph.cols]]
    check = np.zeros((nf, graph.m * graph.dc), dtype=np.int64)
    check[:, graph.slot] = products
    syndrome = np.bitwise_xor.reduce(check.reshape(nf, graph.m, graph.dc), axis=2)
    return ~syndrome.any(axis=1)


def flooding_iteration(graph, chan, c2v):
    """One flooding iteration: new check messages (log domain) and the posteriors they give."""
    post = chan + np.matmul(graph.incidence, c2v)
    v2c = post[:, graph.cols] - c2v
    v2c -= v2c.max(axis=2, keepdims=True)
    prob = np.exp(v2c)
    prob /= prob.sum(axis=2, keepdims=True)
    c2v = np.log(check_update(graph, prob))
    return c2v, chan + np.matmul(graph.incidence, c2v)


def log_posteriors(table, sym_samples, sigma2, iterations, mod=MOD_BPSK):
    """Normalized log posteriors (frames, N, q) after a fixed number of iterations, without stopping."""
    frames = sym_samples if isinstance(sym_samples[0], list) else [sym_samples]
    graph = Graph(table)
    chan = np.stack([channel_llr(graph.q, f, sigma2, mod) for f in frames])
    c2v = np.zeros((len(frames), len(graph.cols), graph.q))
    for _ in range(iterations):
        c2v, post = flooding_iteration(graph, chan, c2v)
    top = post.max(axis=2, keepdims=True)
    return post - top - np.log(np.exp(post - top).sum(axis=2, keepdims=True))


def decode_qspa(table, sym_samples, sigma2, max_iter=30, mod=MOD_BPSK):
    """Flooding QSPA of one or more frames.

    sym_samples is one frame's list of (sums, count, shortened) or a list of
    such frames. Returns hard decisions (frames, N) and the iteration at which
    each frame's syndrome first became zero (0 when it never did). A frame
    stops at that iteration, and only the frames still running are computed.
    """
    frames = sym_samples if isinstance(sym_samples[0], list) else [sym_samples]
    graph = Graph(table)
    q = graph.q
    nf = len(frames)
    ne = len(graph.cols)
    chan = np.stack([channel_llr(q, f, sigma2, mod) for f in frames])
    c2v = np.zeros((nf, ne, q))
    done = np.zeros(nf, dtype=int)
    decisions = np.argmax(chan, axis=2)
    live = np.arange(nf)

    for iteration in range(1, max_iter + 1):
        c2v[live], post = flooding_iteration(graph, chan[live], c2v[live])
        hard = np.argmax(post, axis=2)
        decisions[live] = hard
        satisfied = syndrome_zero(graph, hard)
        done[live[satisfied]] = iteration
        live = live[~satisfied]
        if len(live) == 0:
            break

    return decisions, done


def sigma2_of(table, ebn0_db, mod=MOD_BPSK):
    """Noise variance per real dimension in units of A_b, full-length transmission.

    For BPSK the unit is the amplitude one, and for QAM the noise is set by the
    mean level energy (2^2b - 1) / 3 of a dimension, as ratematch.noisy_samples does.
    """
    b = MOD_BITS[mod]
    energy = ((1 << (2 * b)) - 1) / 3.0
    esn0_db = ebn0_db + 10.0 * np.log10(table.k * MBITS[table.q] / (table.n * dims(table.q, mod)))
    return energy / (2.0 * 10.0 ** (esn0_db / 10.0))
