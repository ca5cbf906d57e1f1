# QAM transmitter, de-rate-matching, HARQ records, checks and decode jobs
import pathlib

import galois
import numpy as np
import pytest

from irbmodel import jobs
from irbmodel.chan import hard_decision_mod
from irbmodel.codes import load_table, mod_dmax, params_ok, table_image, with_qam_dmax
from irbmodel.encoder import encode
from irbmodel.harq import (ModulationStates, pack_process, pack_record, process_words, unpack_process,
                           unpack_record)
from irbmodel.ratematch import (awgn_samples, circular_buffer, derate, modulate, noisy_samples, rate_match,
                                received_symbols, symbols_of_bits, transmitted_columns)
from small_codes import parity_matrix, staircase_code

BPSK, QAM16, QAM64 = 0, 1, 2
CODES = pathlib.Path(__file__).resolve().parents[2] / "codes"


def test_modulate_examples():
    # 16-QAM: label 3 is level 2 (+24), label 2 is level 3 (+72), label 0 is -72, label 1 is -24
    assert modulate([0b10_11_01], 64, QAM16) == [-24, 24, 72]
    assert modulate([0b00_00_00, 0b11_11_11], 64, QAM16) == [-72] * 3 + [24] * 3
    # 64-QAM: labels 0, 1, 3, 2, 6, 7, 5, 4 on levels -84 to +84
    labels = [0, 1, 3, 2, 6, 7, 5, 4]
    assert modulate([label | labels[7 - i] << 3 for i, label in enumerate(labels)], 64, QAM64) == \
        [v for i in range(8) for v in (12 * (2 * i - 7), 12 * (7 - 2 * i))]
    # BPSK: bit 1 is +32, on bit i's own dimension
    assert modulate([0b000101], 64, BPSK) == [32, -32, 32, -32, -32, -32]
    assert modulate([0xA5], 256, QAM16) == [-24, -24, 72, 72]


def test_noisy_bpsk_is_awgn_samples():
    rng = np.random.default_rng(3)
    symbols = [int(x) for x in rng.integers(0, 64, 100)]
    bits = [(s >> i) & 1 for s in symbols for i in range(6)]
    assert noisy_samples(symbols, 64, BPSK, np.random.default_rng(9), 1.5) == \
        awgn_samples(bits, np.random.default_rng(9), 1.5)
    assert symbols_of_bits(bits, 64) == symbols


@pytest.mark.parametrize("mod", [QAM16, QAM64])
def test_noisy_qam(mod):
    rng = np.random.default_rng(4)
    symbols = [int(x) for x in rng.integers(0, 64, 2000)]
    clean = modulate(symbols, 64, mod)
    assert noisy_samples(symbols, 64, mod, np.random.default_rng(1), 80.0) == clean
    noisy = noisy_samples(symbols, 64, mod, np.random.default_rng(1), 10.0)
    assert noisy == noisy_samples(symbols, 64, mod, np.random.default_rng(1), 10.0)
    assert min(noisy) >= -128 and max(noisy) <= 127
    # Noise variance: mean level energy over 2 SNR, in sample units
    b = {QAM16: 2, QAM64: 3}[mod]
    amp = {QAM16: 24, QAM64: 12}[mod]
    want = ((4 ** b - 1) / 3) / (2 * 10.0) * amp * amp
    seen = np.var(np.array(noisy) - np.array(clean))
    assert abs(seen - want) < 0.1 * want


def tiny_table():
    return staircase_code(64, 12, 6, 3, seed=5)


def test_derate_qam_sums_and_counts():
    table = tiny_table()
    S, Pn, rv = 1, 1, 0
    ncb = len(circular_buffer(table, S, Pn))
    E = 16 * ncb + 3
    cols = transmitted_columns(table, S, Pn, rv, E)
    samples = [127 if (t + d) % 2 else -128 for t in range(E) for d in range(3)]
    sums, counts, shortened = derate(table, samples, S, Pn, rv, E, mod=QAM16)
    for col in range(table.n):
        sent = [t for t, c in enumerate(cols) if c == col]
        used = sent[:15]
        assert counts[col] == len(used)
        assert sums[col] == [sum(samples[t * 3 + d] for t in used) for d in range(3)]
    assert shortened == [table.k - S <= col < table.k for col in range(table.n)]

    # Saturation at -2048..2047, and no add onto a count of 15
    stored = ([[2040, -2040, 5]] + [[0, 0, 0]] * (table.n - 1), [3] + [15] * (table.n - 1))
    E = ncb
    samples = [100] * (E * 3)
    sums, counts, _ = derate(table, samples, S, Pn, rv, E, stored=stored, mod=QAM16)
    assert sums[0] == [2047, -1940, 105] and counts[0] == 4
    assert all(sums[c] == [0, 0, 0] and counts[c] == 15 for c in range(1, table.n))


def test_derate_bpsk_unchanged():
    table = tiny_table()
    rng = np.random.default_rng(8)
    E = 20
    samples = [int(x) for x in rng.integers(-128, 128, E * 6)]
    stored = ([[int(x) for x in rng.integers(-512, 512, 6)] for _ in range(table.n)],
              [int(x) for x in rng.integers(0, 16, table.n)])
    sums, counts, _ = derate(table, samples, 0, 0, 1, E, stored=stored)
    cols = transmitted_columns(table, 0, 0, 1, E)
    want_sums = [list(s) for s in stored[0]]
    want_counts = list(stored[1])
    for t, col in enumerate(cols):
        want_sums[col] = [min(max(want_sums[col][i] + samples[t * 6 + i], -512), 511) for i in range(6)]
        want_counts[col] = min(want_counts[col] + 1, 15)
    assert (sums, counts) == (want_sums, want_counts)


def test_qam_record_layout():
    word = pack_record(64, [-1, 2047, -2048], 15, QAM16)
    assert word == 0xFFF | 0x7FF << 12 | 0x800 << 24 | 15 << 60
    assert unpack_record(64, word, QAM16) == ([-1, 2047, -2048], 15)
    word = pack_record(64, [-5, 7], 3, QAM64)
    assert word >> 24 == 3 << 36 and word & 0xFFFFFF == 0xFFB | 7 << 12
    word = pack_record(256, [1, -2, 3, -4], 9, QAM16)
    assert word >> 48 == 9 << 32
    assert unpack_record(256, word, QAM16) == ([1, -2, 3, -4], 9)
    # BPSK keeps its 10-bit sums
    assert pack_record(64, [1, -1, 0, 0, 0, 0], 2) == 1 | 0x3FF << 10 | 2 << 60
    sums = [[3, -4, 5]] * 4
    assert unpack_process(64, pack_process(64, sums, [1, 2, 3, 4], QAM16), QAM16) == (sums, [1, 2, 3, 4])


def test_modulation_state_and_checks():
    table = tiny_table()
    states = ModulationStates()
    check = jobs.decode_check
    assert check(table, 0, 0, 4, 5, QAM16, src_len=12) == (0, 0)
    assert check(table, 0, 0, 4, 5, QAM16, src_len=24) == (jobs.LENGTH, 1)
    assert check(table, 0, 0, 4, 5, QAM64, src_len=8) == (0, 0)
    assert check(table, 0, 0, 4, 5, BPSK, src_len=24) == (0, 0)
    assert check(table, 0, 0, 4, 5, 3, src_len=24) == (jobs.FIELD, 8)
    assert check(table, 0, 0, 0, 5, 3) == (jobs.FIELD, 3)
    assert check(table, 0, 0, 4, 5, QAM16, src_stream=True, urgent=True, src_len=99) == (0, 0)

    gf256 = staircase_code(256, 12, 6, 3, seed=6)
    assert check(gf256, 0, 0, 4, 5, QAM64, src_len=8) == (jobs.FIELD, 8)
    assert check(gf256, 0, 0, 4, 5, QAM16, src_len=16) == (0, 0)

    # Process state: unknown combines, a known other modulation is refused
    combine = dict(harq_en=True, combine=True, states=states, proc=3)
    assert check(table, 0, 0, 4, 5, QAM16, src_len=12, **combine) == (0, 0)
    states.write_back(3, QAM64)
    assert check(table, 0, 0, 4, 5, QAM16, src_len=12, **combine) == (jobs.FIELD, 9)
    assert check(table, 0, 0, 4, 5, QAM16, src_len=13, **combine) == (jobs.FIELD, 9)
    assert check(table, 0, 0, 4, 0, QAM16, **combine) == (jobs.FIELD, 4)
    assert check(table, 0, 0, 4, 5, QAM64, src_len=8, **combine) == (0, 0)
    assert check(table, 0, 0, 4, 5, QAM16, src_len=12, harq_en=True, states=states, proc=3) == (0, 0)
    states.write_back(3, QAM64, ok=False)
    assert check(table, 0, 0, 4, 5, QAM16, src_len=12, **combine) == (0, 0)
    states.write_back(3, BPSK)
    assert check(table, 0, 0, 4, 5, QAM16, src_len=12, **combine) == (jobs.FIELD, 9)
    states.base_written(3)
    assert check(table, 0, 0, 4, 5, QAM16, src_len=12, **combine) == (0, 0)

    assert jobs.stream_beats(table, 5, QAM16) == 2 and jobs.stream_beats(table, 5, QAM64) == 2
    assert jobs.stream_beats(table, 4, QAM64) == 1 and jobs.stream_beats(table, 5, BPSK) == 4
    assert jobs.stream_length_error(table, 5, 0, QAM16) == (jobs.STREAM_LENGTH, 1)
    assert jobs.stream_length_error(table, 5, 1, QAM16) == (0, 0)
    assert jobs.stream_length_error(table, 5, None, QAM16) == (jobs.STREAM_LENGTH, 2)


def test_image_word6():
    table = load_table(CODES / "c64_142_large.json")
    assert table_image(table)[6] == 0
    assert mod_dmax(table, QAM16) == table.dmax == mod_dmax(table, QAM64)
    qam = with_qam_dmax(table, 40, 60)
    image = table_image(qam)
    assert image[6] == 40 | 60 << 8
    assert image[:6] == table_image(table)[:6] and image[7:] == table_image(table)[7:]
    assert (mod_dmax(qam, BPSK), mod_dmax(qam, QAM16), mod_dmax(qam, QAM64)) == (table.dmax, 40, 60)
    assert params_ok(64, 8, 8) and not params_ok(64, 8, 7) and not params_ok(64, 8, 146)
    assert params_ok(64, 9, 16) and not params_ok(64, 9, 15) and params_ok(64, 9, 145)
    assert params_ok(256, 9, 16) and not params_ok(256, 9, 15)
    assert params_ok(256, 10, 32) and not params_ok(256, 10, 31)
    assert not params_ok(64, 10, 145) and not params_ok(64, 0, 40) and not params_ok(64, 8, 0)
    assert params_ok(64, 1, 1) and params_ok(64, 5, 1) and not params_ok(64, 6, 1)


def qam_frame(table, mod, seed, snr_db=None, S=0, Pn=0, rv=0, E=None):
    rng = np.random.default_rng(seed)
    info = [int(x) for x in rng.integers(0, table.q, table.k - S)]
    cw = encode(table, info + [0] * S)
    if E is None:
        E = len(circular_buffer(table, S, Pn))
    symbols = [cw[col] for col in transmitted_columns(table, S, Pn, rv, E)]
    if snr_db is None:
        samples = modulate(symbols, table.q, mod)
    else:
        samples = noisy_samples(symbols, table.q, mod, rng, snr_db)
    return cw, samples, E


@pytest.mark.parametrize("q,mod", [(64, QAM16), (64, QAM64), (256, QAM16)])
def test_noiseless_qam_job(q, mod):
    table = staircase_code(q, 48, 24, 4, seed=11)
    S, Pn = 2, 1
    cw, samples, E = qam_frame(table, mod, 1, S=S, Pn=Pn)
    want = jobs.expected_decode(table, samples, S, Pn, 0, E, 10, mod=mod, src_len=len(samples), harq_en=True)
    assert want.error == 0 and want.converged and want.syndrome_weight == 0
    assert want.result.decisions == cw and want.result.hard[:table.k - S] == cw[:table.k - S]
    assert want.output == jobs.info_bytes(table, cw, S)
    sums, counts = unpack_process(q, process_words(q, want.harq), mod)
    assert counts == [0 if table.k - S <= c < table.k or c >= table.n - Pn else 1 for c in range(table.n)]


@pytest.mark.parametrize("q,mod,snr", [(64, QAM64, 14.0), (64, QAM16, 8.0), (256, QAM16, 8.0)])
def test_noisy_qam_job_and_cut(q, mod, snr):
    table = staircase_code(q, 48, 24, 4, seed=12)
    for seed in range(2):
        cw, samples, E = qam_frame(table, mod, 100 + seed, snr_db=snr)
        full = jobs.expected_decode(table, samples, 0, 0, 0, E, 20, mod=mod)
        assert full.converged and full.result.decisions == cw

        # Cut before the first iteration: the channel hard decisions and their syndrome weight
        cut = jobs.expected_decode(table, samples, 0, 0, 0, E, 20, mod=mod, row_limit=0)
        sums, counts, shortened = derate(table, samples, 0, 0, 0, E, mod=mod)
        hard = [hard_decision_mod(s, c, f, q, mod) for s, c, f in zip(sums, counts, shortened)]
        weight = int(np.count_nonzero(parity_matrix(table) @ galois.GF(q)(hard)))
        assert (cut.iterations, cut.rows, cut.converged, cut.syndrome_weight) == (0, 0, False, weight)
        assert cut.output == jobs.info_bytes(table, hard, 0)


def test_combined_transmissions_use_count():
    # Two rv transmissions combined through a stored process equal one job with both
    table = staircase_code(64, 48, 24, 4, seed=13)
    rng = np.random.default_rng(5)
    cw = encode(table, [int(x) for x in rng.integers(0, 64, table.k)])
    E = 30
    first = noisy_samples([cw[c] for c in transmitted_columns(table, 0, 0, 0, E)], 64, QAM64, rng, 12.0)
    second = noisy_samples([cw[c] for c in transmitted_columns(table, 0, 0, 2, E)], 64, QAM64, rng, 12.0)
    states = ModulationStates()
    one = jobs.expected_decode(table, first, 0, 0, 0, E, 20, mod=QAM64, harq_en=True, states=states, proc=1)
    stored = unpack_process(64, process_words(64, one.harq), QAM64)
    two = jobs.expected_decode(table, second, 0, 0, 2, E, 20, mod=QAM64, stored=stored, harq_en=True,
                               combine=True, states=states, proc=1)
    assert two.error == 0 and two.converged and two.result.decisions == cw
    assert max(two.result.counts) == 2
    refused = jobs.expected_decode(table, second, 0, 0, 2, E, 20, mod=QAM16, stored=stored, harq_en=True,
                                   combine=True, states=states, proc=1)
    assert (refused.error, refused.detail) == (jobs.FIELD, 9)


def test_received_symbols_qam():
    table = staircase_code(64, 48, 24, 4, seed=14)
    cw = encode(table, list(range(24)))
    got = received_symbols(table, cw, 3, ebn0_db=90.0, mod=QAM64)
    assert [s for s, _, _ in got] == [[12 * (2 * lv - 7) for lv in levels] for levels in
                                      [[[0, 1, 3, 2, 7, 6, 4, 5][(c >> 3 * d) & 7] for d in range(2)] for c in cw]]
    assert rate_match(table, cw, 0, 0, 0, 3) == [(cw[c] >> i) & 1 for c in range(3) for i in range(6)]
