"""Floating-point QSPA with flooding, the accuracy reference."""

import numpy as np

from .gf import mul_table
from .params import CHAN_AMP, MBITS

PROB_MIN = 1e-30


def walsh_hadamard(x):
    """Unnormalized transform over the last axis, whose length is a power of two."""
    q = x.shape[-1]
    y = np.array(x, dtype=float)
    lead = y.shape[:-1]
    h = 1
    while h < q:
        y = y.reshape(*lead, q // (2 * h), 2, h)
        a = y[..., 0, :].copy()
        b = y[..., 1, :]
        y[..., 0, :] = a + b
        y[..., 1, :] = a - b
        h *= 2
    return y.reshape(*lead, q)


def symbol_bits(q):
    m = MBITS[q]
    return ((np.arange(q)[:, None] >> np.arange(m)) & 1).astype(float)


def channel_llr(q, sym_samples, sigma2):
    """Per-symbol log-likelihoods from the summed 8-bit samples, shape (N, q).

    A sum over k receptions is a sufficient statistic, so the bit LLR is
    2 * sum / (CHAN_AMP * sigma2) whatever k is. Shortened symbols are pinned
    to zero and punctured ones (k = 0) are flat.
    """
    signs = 2.0 * symbol_bits(q) - 1.0
    llr = np.zeros((len(sym_samples), q))
    for j, (sums, count, shortened) in enumerate(sym_samples):
        if shortened:
            llr[j] = -np.inf
            llr[j, 0] = 0.0
        elif count:
            y = np.asarray(sums, dtype=float) / CHAN_AMP
            llr[j] = signs @ y / sigma2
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


def check_update(graph, prob):
    """Check-to-variable probabilities (frames, edges, q) from variable-to-check ones."""
    nf, ne, q = prob.shape
    rows = np.arange(ne)[:, None]

    # Permute into the check domain
    u = np.zeros_like(prob)
    u[:, rows, graph.perm] = prob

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
    return out[:, rows, graph.perm]


def decode_qspa(table, sym_samples, sigma2, max_iter=30):
    """Flooding QSPA of one or more frames.

    sym_samples is one frame's list of (sums, count, shortened) or a list of
    such frames. Returns hard decisions (frames, N) and the iteration at which
    each frame's syndrome first became zero (0 when it never did).
    """
    frames = sym_samples if isinstance(sym_samples[0], list) else [sym_samples]
    graph = Graph(table)
    q = graph.q
    nf = len(frames)
    ne = len(graph.cols)
    chan = np.stack([channel_llr(q, f, sigma2) for f in frames])
    c2v = np.zeros((nf, ne, q))
    done = np.zeros(nf, dtype=int)
    decisions = np.argmax(chan, axis=2)

    for iteration in range(1, max_iter + 1):
        # Posterior and variable-to-check messages
        post = chan.copy()
        np.add.at(post, (slice(None), graph.cols), c2v)
        v2c = post[:, graph.cols] - c2v
        v2c -= v2c.max(axis=2, keepdims=True)
        prob = np.exp(v2c)
        prob /= prob.sum(axis=2, keepdims=True)

        c2v = np.log(check_update(graph, prob))

        # Decisions and syndrome
        post = chan.copy()
        np.add.at(post, (slice(None), graph.cols), c2v)
        hard = np.argmax(post, axis=2)
        live = done == 0
        decisions[live] = hard[live]
        check = np.zeros((nf, graph.m * graph.dc), dtype=int)
        check[:, graph.slot] = np.take_along_axis(
            graph.perm[None].repeat(nf, 0), hard[:, graph.cols, None], axis=2)[..., 0]
        syndrome = np.bitwise_xor.reduce(check.reshape(nf, graph.m, graph.dc), axis=2)
        satisfied = ~syndrome.any(axis=1)
        done[live & satisfied] = iteration
        if done.all():
            break

    return decisions, done


def sigma2_of(table, ebn0_db):
    """Noise variance per real dimension for BPSK at amplitude one, full-length transmission."""
    esn0_db = ebn0_db + 10.0 * np.log10(table.k / table.n)
    return 1.0 / (2.0 * 10.0 ** (esn0_db / 10.0))
