"""Rate matching, de-rate-matching with HARQ combining, and a BPSK/AWGN channel."""

import numpy as np

from .params import CHAN_AMP, COUNT_MAX, MBITS, SAMPLE_MAX, SAMPLE_MIN, SUM_MAX, SUM_MIN


def circular_buffer(table, S, Pn):
    assert 0 <= S < table.k and 0 <= Pn < table.m
    return list(range(table.k - S)) + list(range(table.k, table.n - Pn))


def transmitted_columns(table, S, Pn, rv, E):
    buffer = circular_buffer(table, S, Pn)
    start = rv * len(buffer) // 4
    return [buffer[(start + t) % len(buffer)] for t in range(E)]


def rate_match(table, cw, S, Pn, rv, E):
    """E * m code bits, bit 0 of each symbol first."""
    m = MBITS[table.q]
    bits = []
    for col in transmitted_columns(table, S, Pn, rv, E):
        bits.extend((cw[col] >> i) & 1 for i in range(m))
    return bits


def pack_bits(bits):
    """Bytes, least significant bit first."""
    out = bytearray((len(bits) + 7) // 8)
    for index, bit in enumerate(bits):
        out[index >> 3] |= (bit & 1) << (index & 7)
    return bytes(out)


def saturate(value, low, high):
    return min(max(value, low), high)


def derate(table, samples, S, Pn, rv, E, stored=None):
    """Per-symbol sums, receive counts and shortened flags.

    stored is a previous (sums, counts) pair, for example an unpacked HARQ
    process, to combine with.
    """
    m = MBITS[table.q]
    n = table.n
    assert len(samples) == E * m
    if stored is None:
        sums = [[0] * m for _ in range(n)]
        counts = [0] * n
    else:
        sums = [list(map(int, symbol)) for symbol in stored[0]]
        counts = [int(count) for count in stored[1]]

    for t, col in enumerate(transmitted_columns(table, S, Pn, rv, E)):
        for i in range(m):
            sums[col][i] = saturate(sums[col][i] + int(samples[t * m + i]), SUM_MIN, SUM_MAX)
        counts[col] = min(counts[col] + 1, COUNT_MAX)

    shortened = [table.k - S <= col < table.k for col in range(n)]
    return sums, counts, shortened


def sym_samples(sums, counts, shortened):
    return list(zip(sums, counts, shortened))


def awgn_samples(bits, rng, esn0_db):
    """BPSK (bit 1 sent as +1) over AWGN, quantized to signed 8 bits with 1.0 = CHAN_AMP."""
    sigma = np.sqrt(1.0 / (2.0 * 10.0 ** (esn0_db / 10.0)))
    tx = 2.0 * np.asarray(bits, dtype=float) - 1.0
    rx = tx + sigma * rng.standard_normal(len(tx))
    quantized = np.clip(np.rint(rx * CHAN_AMP), SAMPLE_MIN, SAMPLE_MAX)
    return [int(value) for value in quantized]


def received_symbols(table, cw, seed, esn0_db=None, ebn0_db=None, S=0, Pn=0, rv=0, E=None,
                     stored=None):
    """Rate match, send over BPSK/AWGN, quantize and de-rate-match one codeword.

    Give exactly one of esn0_db or ebn0_db. Eb/N0 counts the K - S information
    symbols over the E transmitted ones. seed is an int or a numpy Generator.
    """
    assert (esn0_db is None) != (ebn0_db is None)
    if E is None:
        E = len(circular_buffer(table, S, Pn))
    if esn0_db is None:
        esn0_db = ebn0_db + 10.0 * np.log10((table.k - S) / E)
    rng = seed if isinstance(seed, np.random.Generator) else np.random.default_rng(seed)
    bits = rate_match(table, cw, S, Pn, rv, E)
    samples = awgn_samples(bits, rng, esn0_db)
    sums, counts, shortened = derate(table, samples, S, Pn, rv, E, stored)
    return sym_samples(sums, counts, shortened)
