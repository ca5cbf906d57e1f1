# Layered decoder: convergence, stop rule and final syndrome
import pathlib
import time

import galois
import numpy as np
import pytest

from irbmodel.codes import load_table
from irbmodel.decoder import decode
from irbmodel.encoder import encode
from irbmodel.ratematch import received_symbols
from small_codes import parity_matrix, staircase_code

MBITS = {64: 6, 256: 8}
CODES = pathlib.Path(__file__).resolve().parents[2] / "codes"


def noiseless_samples(cw, q):
    return [([32 if (sym >> i) & 1 else -32 for i in range(MBITS[q])], 1, False) for sym in cw]


def galois_weight(table, decisions):
    syndrome = parity_matrix(table) @ galois.GF(table.q)(decisions)
    return int(np.count_nonzero(syndrome))


def random_codeword(table, seed, S=0):
    rng = np.random.default_rng(seed)
    return encode(table, [int(x) for x in rng.integers(0, table.q, table.k - S)])


@pytest.mark.parametrize("q, n, k, dc", [(64, 142, 71, 4), (256, 106, 53, 4), (64, 48, 24, 6)])
def test_noiseless_converges_in_first_iteration(q, n, k, dc):
    table = staircase_code(q, n, k, dc, seed=n)
    cw = random_codeword(table, 1)
    result = decode(table, noiseless_samples(cw, q), 10)
    assert result.converged
    assert result.iterations == 1
    assert result.syndrome_weight == 0
    assert result.decisions == cw


@pytest.mark.parametrize("name", ["c64_142_small", "c64_142_large", "c64_378_large", "c256_106_large"])
def test_committed_codes_noiseless(name):
    table = load_table(CODES / f"{name}.json")
    cw = random_codeword(table, 3)
    assert galois_weight(table, cw) == 0
    result = decode(table, noiseless_samples(cw, table.q), 10)
    assert result.converged
    assert result.iterations == 1
    assert result.decisions == cw


def test_zero_iterations_keeps_hard_decisions():
    table = staircase_code(64, 142, 71, 4, seed=3)
    cw = random_codeword(table, 2)
    samples = received_symbols(table, cw, 5, ebn0_db=1.0)
    hard = [sum(1 << i for i in range(6) if s[0][i] > 0) for s in samples]
    result = decode(table, samples, 0)
    assert result.iterations == 0
    assert result.decisions == hard
    assert result.syndrome_weight == galois_weight(table, hard)
    assert not result.converged


def test_unconverged_weight_matches_galois():
    table = staircase_code(64, 142, 71, 4, seed=3)
    cw = random_codeword(table, 4)
    samples = received_symbols(table, cw, 6, ebn0_db=0.0)
    result = decode(table, samples, 2)
    assert not result.converged
    assert result.iterations == 2
    assert result.syndrome_weight == galois_weight(table, result.decisions) > 0


@pytest.mark.parametrize("seed", range(4))
def test_stop_rule_replay(seed):
    # Replay the run counter from the traced write-backs, with galois syndromes
    table = staircase_code(64, 142, 71, 4, seed=10 + seed)
    field_class = galois.GF(64)
    cw = random_codeword(table, seed)
    samples = received_symbols(table, cw, 100 + seed, ebn0_db=4.0)
    hard = [sum(1 << i for i in range(6) if s[0][i] > 0) for s in samples]
    writes = []
    result = decode(table, samples, 20, trace=lambda **kw: writes.append(kw))

    decisions = list(hard)
    run = 0
    stop = None
    for index, write in enumerate(writes):
        row = write["row"]
        new = [lane[5] for lane in write["lanes"]]
        changed = any(decisions[c] != d for c, d in zip(row.cols, new))
        for c, d in zip(row.cols, new):
            decisions[c] = d
        check = np.sum(field_class(row.h) * field_class([decisions[c] for c in row.cols]))
        run = 0 if changed or check != 0 else run + 1
        if run == table.m:
            stop = index
            break

    assert result.converged == (stop is not None)
    if stop is not None:
        assert stop == len(writes) - 1
        assert result.iterations == writes[stop]["iteration"]
    assert result.decisions == decisions
    assert result.syndrome_weight == galois_weight(table, decisions)


def test_high_snr_decodes_codeword():
    table = staircase_code(64, 142, 71, 4, seed=5)
    for seed in range(3):
        cw = random_codeword(table, seed)
        result = decode(table, received_symbols(table, cw, seed, ebn0_db=5.0), 10)
        assert result.converged
        assert result.decisions == cw


def test_shortened_and_punctured_noiseless():
    table = staircase_code(64, 60, 30, 4, seed=7)
    S, Pn = 5, 4
    cw = random_codeword(table, 8, S)
    samples = received_symbols(table, cw, 1, esn0_db=60.0, S=S, Pn=Pn)
    result = decode(table, samples, 10)
    assert result.converged
    assert result.syndrome_weight == 0
    assert result.decisions == cw


def test_frame_speed():
    table = staircase_code(64, 142, 71, 4, seed=5)
    cw = random_codeword(table, 1)
    samples = received_symbols(table, cw, 2, ebn0_db=0.5)
    begin = time.perf_counter()
    result = decode(table, samples, 10)
    elapsed = time.perf_counter() - begin
    assert result.iterations == 10
    assert elapsed < 5.0


def test_row_limit_stops_mid_iteration():
    table = staircase_code(64, 142, 71, 4, seed=12)
    cw = random_codeword(table, 9)
    samples = received_symbols(table, cw, 9, ebn0_db=1.0)
    writes = []
    decode(table, samples, 5, trace=lambda **kw: writes.append(kw))
    limit = 2 * table.m + 5
    assert len(writes) > limit

    decisions = [sum(1 << i for i in range(6) if s[0][i] > 0) for s in samples]
    for write in writes[:limit]:
        for c, lane in zip(write["row"].cols, write["lanes"]):
            decisions[c] = lane[5]
    result = decode(table, samples, 5, row_limit=limit)
    assert result.decisions == decisions
    assert result.iterations == 3
    assert result.syndrome_weight == galois_weight(table, decisions)
