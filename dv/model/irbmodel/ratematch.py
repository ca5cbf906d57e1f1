"""Rate matching, de-rate-matching with HARQ combining, and an AWGN channel for BPSK, 16- and 64-QAM."""

import numpy as np

from .params import (CHAN_AMP, COUNT_MAX, MBITS, MOD_AMP, MOD_BITS, MOD_BPSK, QSUM_MAX, QSUM_MIN, SAMPLE_MAX,
                     SAMPLE_MIN, SUM_MAX, SUM_MIN, dims)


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


def derate(table, samples, S, Pn, rv, E, stored=None, mod=MOD_BPSK):
    """Per-symbol sums (D each), receive counts and shortened flags.

    stored is a previous (sums, counts) pair, for example an unpacked HARQ
    process, to combine with.
    """
    D = dims(table.q, mod)
    n = table.n
    assert len(samples) == E * D
    if stored is None:
        sums = [[0] * D for _ in range(n)]
        counts = [0] * n
    else:
        sums = [list(map(int, symbol))[:D] for symbol in stored[0]]
        counts = [int(count) for count in stored[1]]

    for t, col in enumerate(transmitted_columns(table, S, Pn, rv, E)):
        if mod == MOD_BPSK:
            for i in range(D):
                sums[col][i] = saturate(sums[col][i] + int(samples[t * D + i]), SUM_MIN, SUM_MAX)
            counts[col] = min(counts[col] + 1, COUNT_MAX)
        elif counts[col] < COUNT_MAX:
            # A QAM transmission onto a full count adds nothing, so the sums keep matching the count
            for d in range(D):
                sums[col][d] = saturate(sums[col][d] + int(samples[t * D + d]), QSUM_MIN, QSUM_MAX)
            counts[col] += 1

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


def modulate(symbols, q, mod):
    """Noiseless samples of transmitted symbols, D per symbol: the level of each dimension's Gray label."""
    b = MOD_BITS[mod]
    D = dims(q, mod)
    mask = (1 << b) - 1
    samples = []
    for symbol in symbols:
        for d in range(D):
            label = (int(symbol) >> (d * b)) & mask
            level = label_level(label)
            samples.append((2 * level - (1 << b) + 1) * MOD_AMP[mod])
    return samples


def label_level(label):
    level = 0
    while label:
        level ^= label
        label >>= 1
    return level


def symbols_of_bits(bits, q):
    m = MBITS[q]
    return [sum(int(bits[t * m + i]) << i for i in range(m)) for t in range(len(bits) // m)]


def dim_snr_db(table, S, E, ebn0_db, mod=MOD_BPSK):
    """Energy of one sample dimension over N0 for an Eb/N0 that counts the K - S information symbols.

    For BPSK this is the Es/N0 that awgn_samples takes.
    """
    D = dims(table.q, mod)
    return ebn0_db + 10.0 * np.log10((table.k - S) * MBITS[table.q] / (E * D))


def noisy_samples(symbols, q, mod, rng, snr_db):
    """Samples of transmitted symbols over AWGN, rounded and saturated to signed 8 bits.

    snr_db is the mean energy of one dimension's levels over N0, so the noise has the variance
    (2^2b - 1) / 3 / (2 SNR) in units of A_b. For BPSK this gives exactly awgn_samples.
    """
    b = MOD_BITS[mod]
    energy = ((1 << (2 * b)) - 1) / 3.0
    sigma = np.sqrt(energy / (2.0 * 10.0 ** (snr_db / 10.0)))
    tx = np.asarray(modulate(symbols, q, mod), dtype=float) / MOD_AMP[mod]
    rx = tx + sigma * rng.standard_normal(len(tx))
    quantized = np.clip(np.rint(rx * MOD_AMP[mod]), SAMPLE_MIN, SAMPLE_MAX)
    return [int(value) for value in quantized]


def received_symbols(table, cw, seed, esn0_db=None, ebn0_db=None, S=0, Pn=0, rv=0, E=None,
                     stored=None, mod=MOD_BPSK):
    """Rate match, send over AWGN, quantize and de-rate-match one codeword.

    Give exactly one of esn0_db or ebn0_db. esn0_db is the energy of one sample dimension over N0, Es/N0 of
    the BPSK bits for BPSK. Eb/N0 counts the K - S information symbols over the E transmitted ones. seed is
    an int or a numpy Generator.
    """
    assert (esn0_db is None) != (ebn0_db is None)
    if E is None:
        E = len(circular_buffer(table, S, Pn))
    if esn0_db is None:
        esn0_db = dim_snr_db(table, S, E, ebn0_db, mod)
    rng = seed if isinstance(seed, np.random.Generator) else np.random.default_rng(seed)
    if mod == MOD_BPSK:
        samples = awgn_samples(rate_match(table, cw, S, Pn, rv, E), rng, esn0_db)
    else:
        symbols = [cw[col] for col in transmitted_columns(table, S, Pn, rv, E)]
        samples = noisy_samples(symbols, table.q, mod, rng, esn0_db)
    sums, counts, shortened = derate(table, samples, S, Pn, rv, E, stored, mod)
    return sym_samples(sums, counts, shortened)
