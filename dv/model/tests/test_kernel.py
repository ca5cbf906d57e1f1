# Compiled accuracy kernel against the bit-accurate model
import pathlib
import sys

import numpy as np
import pytest

from irbmodel.codes import load_table
from irbmodel.decoder import decode
from irbmodel.encoder import encode
from irbmodel.ratematch import circular_buffer, received_symbols

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "accuracy"))

from kernel import Kernel, product_options  # noqa: E402
import variants  # noqa: E402

CODES = ["c64_142_small", "c256_106_large"]


def model_run(table, samples, max_iter):
    """The model's result and its final posterior per column and message per edge."""
    posteriors = {}
    messages = {}

    def trace(iteration, position, row, lanes, run):
        for lane, (col, entry) in enumerate(zip(row.cols, lanes)):
            posteriors[col] = entry[3]
            messages[(position, lane)] = entry[4]

    result = decode(table, samples, max_iter, trace=trace)
    return result, posteriors, messages


def stored(msg):
    return [int(msg.floor)] + [value for entry in msg.entries for value in entry]


def kernel_msg(row_of_state):
    length = int(row_of_state[0])
    return [int(row_of_state[1])] + [int(x) for x in row_of_state[2:2 + 2 * length]]


def check_same(table, kern, samples, max_iter):
    expect, posteriors, messages = model_run(table, samples, max_iter)
    got = kern.decode(samples, max_iter, product_options(table), state=True)
    assert got.decisions == expect.decisions
    assert got.hard_decisions == expect.hard_decisions
    assert got.iterations == expect.iterations
    assert got.converged == expect.converged
    assert got.syndrome_weight == expect.syndrome_weight
    for col, msg in posteriors.items():
        assert kernel_msg(got.posteriors[col]) == stored(msg), f"posterior of column {col}"
    edge = 0
    for position, row in enumerate(table.rows):
        for lane in range(len(row.cols)):
            if (position, lane) in messages:
                assert kernel_msg(got.messages[edge]) == stored(messages[(position, lane)]), \
                    f"message of row {position} lane {lane}"
            edge += 1
    return expect


@pytest.fixture(scope="module", params=CODES)
def setup(request):
    table = load_table(ROOT / "dv" / "codes" / f"{request.param}.json")
    return table, Kernel(table)


def test_random_frames_match(setup):
    """Frames from FER near one to clean ones, so both converged and failed decodes are compared."""
    table, kern = setup
    rng = np.random.default_rng(table.q + table.n)
    outcomes = set()
    for ebn0_db in (1.0, 1.5, 2.5):
        for _ in range(2):
            cw = encode(table, [int(x) for x in rng.integers(0, table.q, table.k)])
            samples = received_symbols(table, cw, rng, ebn0_db=ebn0_db)
            result = check_same(table, kern, samples, 15)
            outcomes.add((result.converged, result.decisions == cw))
    assert (True, True) in outcomes and (False, False) in outcomes


def test_state_after_each_iteration_matches(setup):
    """Stopping after 1, 2 and 3 iterations compares every message as it was at that point."""
    table, kern = setup
    rng = np.random.default_rng(7)
    cw = encode(table, [int(x) for x in rng.integers(0, table.q, table.k)])
    samples = received_symbols(table, cw, rng, ebn0_db=1.0)
    for max_iter in (1, 2, 3):
        check_same(table, kern, samples, max_iter)


def test_combined_punctured_and_shortened_symbols_match(setup):
    """Receive counts above one, punctured parity and shortened information reach every channel path."""
    table, kern = setup
    rng = np.random.default_rng(11)
    shorten = 5
    punctured = 4
    info = [int(x) for x in rng.integers(0, table.q, table.k - shorten)] + [0] * shorten
    cw = encode(table, info)
    length = len(circular_buffer(table, shorten, punctured))
    first = received_symbols(table, cw, rng, ebn0_db=0.5, S=shorten, Pn=punctured, rv=0, E=length // 2)
    sums = [list(s) for s, _, _ in first]
    counts = [k for _, k, _ in first]
    samples = received_symbols(table, cw, rng, ebn0_db=0.5, S=shorten, Pn=punctured, rv=1, E=length,
                               stored=(sums, counts))
    counts_seen = {k for _, k, _ in samples}
    assert {0, 1, 2} <= counts_seen
    assert any(short for _, _, short in samples)
    check_same(table, kern, samples, 15)


def test_runner_frames_follow_the_model_channel():
    """The runner's fast frame generator draws exactly what ratematch.received_symbols does."""
    import run

    table = run.table_of("c64_142_small")
    codewords, samples = run.frames("c64_142_small", 1.9, 0)
    rng = np.random.default_rng([run.SEED, run.CODES.index("c64_142_small"), 1900, 0])
    for cw, sums in zip(codewords[:3], samples[:3]):
        expect_cw = encode(table, [int(x) for x in rng.integers(0, table.q, table.k)])
        expect = received_symbols(table, expect_cw, rng, ebn0_db=1.9)
        assert list(cw) == expect_cw
        assert [list(map(int, row)) for row in sums] == [list(s) for s, _, _ in expect]
        assert all(count == 1 and not short for _, count, short in expect)


@pytest.mark.parametrize("code", CODES)
def test_harness_steps_end_in_the_model(code):
    """The step chain passes through the former out-of-list rule and ends in the model's options."""
    table = load_table(ROOT / "dv" / "codes" / f"{code}.json")
    chain = dict(variants.steps(table))
    assert chain["scaling"] == variants.full_last(table)
    assert chain["floor_offsets"] == product_options(table)
    assert chain["scaling"] != chain["floor_offsets"]
    assert variants.all_variants(table)["model"] == product_options(table)


@pytest.mark.parametrize("code", CODES)
def test_swept_variants_change_only_their_fields(code):
    """A swept name sets the named fields, with offsets in the product's integer units."""
    table = load_table(ROOT / "dv" / "codes" / f"{code}.json")
    product = product_options(table)
    same = f"model:cn={product.floor_delta},chan={product.chan_floor_delta},scale={table.scale}"
    assert variants.variant(same, table) == product
    moved = variants.variant("model:cn=5,chan=7,scale=30", table)
    assert (moved.floor_delta, moved.chan_floor_delta, moved.scale) == (5, 7, 30)
    assert moved.nm == product.nm and moved.vmax == product.vmax
    capped = variants.variant("float_caps:cn=5,chan=7", table)
    unit = 1 << variants.FRAC_BITS
    assert (capped.floor_mode, capped.floor_delta, capped.chan_floor_delta) == ("last_minus", 5 * unit, 7 * unit)
    assert capped.ecn_exact and capped.chan_float and capped.nm == product.nm and capped.scale == 32
    with pytest.raises(KeyError):
        variants.variant("model:width=3", table)


def test_capped_check_node_offset_changes_the_messages():
    """With the exact check node the offset rule keeps the list lengths and changes the messages."""
    table = load_table(ROOT / "dv" / "codes" / "c64_142_small.json")
    kern = Kernel(table)
    rng = np.random.default_rng(7)
    cw = encode(table, [int(x) for x in rng.integers(0, table.q, table.k)])
    sums = np.array([list(s) for s, _, _ in received_symbols(table, cw, rng, ebn0_db=1.5)])
    plain = kern.decode_arrays(sums, 1, variants.float_caps(table), state=True)
    lowered = kern.decode_arrays(sums, 1, variants.variant("float_caps:cn=8,chan=0", table), state=True)
    assert plain.hard_decisions == lowered.hard_decisions
    assert (plain.messages[:, 0] == lowered.messages[:, 0]).all()
    assert (plain.messages != lowered.messages).any()


@pytest.mark.parametrize("code,mod,ebn0", [("c64_142_small", 2, 5.0), ("c256_106_large", 1, 3.5)])
def test_qam_frames_match(code, mod, ebn0):
    # The kernel decodes from the model's QAM channel lists, so the rest of the decoder must agree
    table = load_table(ROOT / "dv" / "codes" / f"{code}.json")
    kern = Kernel(table)
    options = product_options(table)
    rng = np.random.default_rng(77 + mod)
    for frame in range(4):
        S = 3 * frame
        Pn = frame
        E = len(circular_buffer(table, S, Pn)) + 5 * frame
        cw = encode(table, [int(x) for x in rng.integers(0, table.q, table.k - S)] + [0] * S)
        samples = received_symbols(table, cw, rng, ebn0_db=ebn0 - 0.5 * frame, S=S, Pn=Pn, rv=frame, E=E, mod=mod)
        expect = decode(table, samples, 8, mod=mod)
        got = kern.decode_mod(samples, 8, options, mod)
        assert got.decisions == expect.decisions
        assert got.hard_decisions == expect.hard_decisions
        assert (got.iterations, got.converged, got.syndrome_weight) == \
            (expect.iterations, expect.converged, expect.syndrome_weight)


def test_runner_qam_frames_follow_the_model_channel():
    """The QAM mode's frames are what ratematch.received_symbols draws for the code's modulation."""
    import run

    run.set_modulation({"c64_142_small": 2}, {"c64_142_small": 32})
    try:
        table = run.table_of("c64_142_small")
        assert (table.dmax16, table.dmax64) == (32, 32)
        codewords, samples = run.frames("c64_142_small", 7.0, 0)
        rng = np.random.default_rng([run.SEED, run.CODES.index("c64_142_small"), 7000, 0, 2])
        for cw, sums in zip(codewords[:3], samples[:3]):
            expect_cw = encode(table, [int(x) for x in rng.integers(0, table.q, table.k)])
            expect = received_symbols(table, expect_cw, rng, ebn0_db=7.0, mod=2)
            assert list(cw) == expect_cw
            assert [list(map(int, row)) for row in sums] == [list(s) for s, _, _ in expect]
    finally:
        run.set_modulation({}, {})
