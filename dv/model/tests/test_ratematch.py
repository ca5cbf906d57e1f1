# Rate matching, de-rate-matching and HARQ records
import numpy as np
import pytest

from irbmodel.encoder import encode
from irbmodel.harq import pack_process, pack_record, process_bytes, process_words, unpack_process, unpack_record
from irbmodel.ratematch import derate, pack_bits, rate_match, received_symbols
from small_codes import staircase_code

MBITS = {64: 6, 256: 8}


def bpsk(bits, amplitude=32):
    return [amplitude if b else -amplitude for b in bits]


def codeword_for(table, S, seed):
    rng = np.random.default_rng(seed)
    info = [int(x) for x in rng.integers(0, table.q, table.k - S)]
    return encode(table, info)


@pytest.mark.parametrize("q", [64, 256])
@pytest.mark.parametrize("rv", [0, 1, 2, 3])
def test_round_trip_signs_and_counts(q, rv):
    table = staircase_code(q, 40, 20, 4, seed=4)
    m = MBITS[q]
    S, Pn = 3, 5
    cw = codeword_for(table, S, rv)
    ncb = 20 - S + 20 - Pn
    for E in (10, ncb, ncb + 7, 3 * ncb):
        bits = rate_match(table, cw, S, Pn, rv, E)
        assert len(bits) == E * m
        sums, counts, shortened = derate(table, bpsk(bits), S, Pn, rv, E)

        # Every column's count, from the wrap of the circular buffer worked out by position
        buffer = [c for c in range(40) if c < 20 - S or 20 <= c < 40 - Pn]
        start = (rv * ncb) // 4
        expected = [0] * 40
        for t in range(E):
            expected[buffer[(start + t) % ncb]] += 1
        assert counts == expected

        for col in range(40):
            assert shortened[col] == (17 <= col < 20)
            for i in range(m):
                bit = (cw[col] >> i) & 1
                assert sums[col][i] == (32 if bit else -32) * counts[col]


def test_rv_start_positions():
    # Ncb = 20 - 3 + 20 - 5 = 32, so rv starts at buffer entries 0, 8, 16 and 24
    table = staircase_code(64, 40, 20, 4, seed=4)
    cw = list(range(40))
    first = [rate_match(table, [c % 64 for c in cw], 3, 5, rv, 1) for rv in range(4)]
    symbols = [sum(bit << i for i, bit in enumerate(bits)) for bits in first]
    # Buffer entries 0, 8, 16 and 24 are columns 0, 8, 16 and 20 + 7
    assert symbols == [0, 8, 16, 27]


def test_punctured_and_shortened_never_sent():
    table = staircase_code(64, 40, 20, 4, seed=5)
    cw = codeword_for(table, 6, 1)
    E = 200
    _, counts, shortened = derate(table, [1] * (E * 6), 6, 4, 2, E)
    assert all(counts[c] == 0 for c in range(14, 20))
    assert all(counts[c] == 0 for c in range(36, 40))
    assert all(counts[c] > 0 for c in list(range(14)) + list(range(20, 36)))
    assert sum(shortened) == 6


def test_saturation_and_count_limit():
    table = staircase_code(64, 12, 6, 3, seed=1)
    S, Pn = 0, 0
    E = 12 * 20
    samples = [127] * (E * 6)
    sums, counts, _ = derate(table, samples, S, Pn, 0, E)
    assert counts == [15] * 12
    assert all(s == 511 for symbol in sums for s in symbol)

    samples = [-128] * (E * 6)
    sums, _, _ = derate(table, samples, S, Pn, 0, E)
    assert all(s == -512 for symbol in sums for s in symbol)


def test_saturation_is_per_addition():
    # Stored 500, then +127 saturates to 511 before -128 brings it to 383
    table = staircase_code(64, 12, 6, 3, seed=1)
    stored = ([[500] * 6 for _ in range(12)], [1] * 12)
    samples = [127] * 72 + [-128] * 72
    sums, counts, _ = derate(table, samples, 0, 0, 0, 24, stored)
    assert sums[0] == [383] * 6
    assert counts == [3] * 12


def test_harq_combining_adds_to_stored():
    table = staircase_code(64, 40, 20, 4, seed=6)
    cw = codeword_for(table, 0, 3)
    bits = rate_match(table, cw, 0, 0, 0, 40)
    first = derate(table, bpsk(bits, 20), 0, 0, 0, 40)
    words = pack_process(64, first[0], first[1])
    bits2 = rate_match(table, cw, 0, 0, 2, 40)
    second = derate(table, bpsk(bits2, 10), 0, 0, 2, 40, unpack_process(64, words))
    for col in range(40):
        for i in range(6):
            bit = (cw[col] >> i) & 1
            assert second[0][col][i] == (30 if bit else -30)
        assert second[1][col] == 2


def test_record_layout_gf64():
    word = pack_record(64, [1, -1, 511, -512, 0, 3], 15)
    assert word & 0x3FF == 1
    assert (word >> 10) & 0x3FF == 0x3FF
    assert (word >> 20) & 0x3FF == 0x1FF
    assert (word >> 30) & 0x3FF == 0x200
    assert (word >> 50) & 0x3FF == 3
    assert word >> 60 == 15
    assert (word >> 60) << 60 | (word & ((1 << 60) - 1)) == word
    assert unpack_record(64, word) == ([1, -1, 511, -512, 0, 3], 15)


def test_record_layout_gf256():
    sums = [-3, 7, 0, -512, 511, 1, -1, 100]
    word = pack_record(256, sums, 9)
    assert word >> 84 == 0
    assert (word >> 80) & 0xF == 9
    assert (word >> 70) & 0x3FF == 100
    assert unpack_record(256, word) == (sums, 9)
    image = process_bytes(256, [word, 1])
    assert len(image) == 32
    assert image[10] == 9
    assert process_words(256, image) == [word, 1]


def test_pack_bits_lsb_first():
    assert pack_bits([1, 0, 0, 0, 0, 0, 0, 0, 0, 1]) == bytes([0x01, 0x02])
    assert pack_bits([0, 1, 1, 0, 0, 0, 0, 1]) == bytes([0x86])


def test_received_symbols_noiseless_limit():
    # At very high SNR the quantized samples are exactly +-32
    table = staircase_code(64, 40, 20, 4, seed=8)
    cw = codeword_for(table, 2, 5)
    samples = received_symbols(table, cw, 3, esn0_db=60.0, S=2, Pn=1, rv=1, E=50)
    bits = rate_match(table, cw, 2, 1, 1, 50)
    expected = derate(table, bpsk(bits), 2, 1, 1, 50)
    assert [list(s) for s in samples] == [[a, b, c] for a, b, c in zip(*expected)]
