# irb_ecn against the model, with streamed inputs
import os
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge

import ecn_rounds
import irb_unit
from irb_unit import NM, VMAX
from irbmodel.cnu import scale_msg
from irbmodel.ecn import ecn
from irbmodel.lists import Msg

BANKS = 2
ECN_VIS = 4


def scaled_build():
    return os.environ.get("IRB_ECN_SCALED") == "1"


# Stimulus

def arrival_steps(rng, length, nm, style):
    """Step from which each entry is visible, relative to this ECN's step 0."""
    if style == "full" or length == 1:
        return [0] * length
    if style == "producer":
        # Entry e popped by an ECN one level up at its step t_e, ECN_LAG earlier
        steps, t = [0], 0
        for _ in range(length - 1):
            t += 1 + (rng.randrange(1, 4) if rng.random() < 0.3 else 0)
            steps.append(max(0, t - ECN_VIS))
        return steps
    # Late bursts: nothing past entry 0 for a while, then several at once
    steps, s = [0], rng.randrange(0, nm)
    for _ in range(length - 1):
        steps.append(s)
        if rng.random() < 0.3:
            s += rng.randrange(1, 6)
    return steps


def subspace_list(rng, q, size):
    length = rng.randint(1, min(size, NM[q]))
    symbols = rng.sample(range(size), length)
    values = sorted([VMAX[q]] + [rng.choice([VMAX[q], VMAX[q] - 1, VMAX[q] - 7]) for _ in range(length - 1)],
                    reverse=True)
    return Msg(list(zip(symbols, values)), max(0, values[-1] - rng.randrange(4)))


def operand(rng, q, style):
    nm = NM[q]
    if style == "one":
        return irb_unit.random_list(rng, q, 1, "spread")
    if style == "short":
        return irb_unit.random_list(rng, q, rng.randint(2, 4), irb_unit.random_kind(rng), order="stream")
    if style == "flat":
        return Msg([(s, VMAX[q]) for s in range(nm)], VMAX[q])
    if style == "subspace":
        return subspace_list(rng, q, rng.choice([2, 4, 8, 16]))
    return irb_unit.random_list(rng, q, irb_unit.random_length(rng, q), irb_unit.random_kind(rng),
                                order=rng.choice(["value", "stream", "shuffled_ties"]))


def ecn_row(rng, q):
    nm = NM[q]
    style = rng.choice(["random"] * 4 + ["one", "short", "flat", "subspace", "mixed"])
    if style == "mixed":
        a = operand(rng, q, rng.choice(["random", "one", "short", "flat", "subspace"]))
        b = operand(rng, q, rng.choice(["random", "one", "short", "flat", "subspace"]))
    else:
        a, b = operand(rng, q, style), operand(rng, q, style)
    a_vis = arrival_steps(rng, len(a), nm, rng.choice(["full", "producer", "producer", "late"]))
    b_vis = arrival_steps(rng, len(b), nm, rng.choice(["full", "full", "producer", "late"]))
    return dict(a=a, b=b, a_vis=a_vis, b_vis=b_vis)


def visible(vis, step):
    return sum(1 for s in vis if s <= step)


async def run_rows(dut, q, rows, seed, reset_row=None, starts=None, flushes=()):
    """Rows of field q, or each of its own field row["q"], back to back unless `starts` gives their cycles.
    A flush drops what a row in flight would still give after it."""
    lay = irb_unit.current_layout()
    irb_unit.check_width(dut.i_a, lay.list_w)
    assert irb_unit.lane_count(dut.o_list, lay.list_w) == BANKS
    scaled = scaled_build()
    out_lag = 3 + (2 if scaled else 0)
    rng = random.Random(seed)
    total = len(rows)
    for n, row in enumerate(rows):
        row.setdefault("q", q)
        row["scale"] = rng.choice([29, 32, 24, 31]) if scaled else 29
        out, steps = ecn(row["a"], row["b"], row["q"], row["a_vis"], row["b_vis"], 0)
        if scaled:
            out = scale_msg(out, row["q"], row["scale"])
        row["out"], row["steps"] = irb_unit.as_pair(out), steps
        row["bank"] = n % BANKS

    # Rows back to back every n_m + 2 cycles, with an occasional gap
    if starts is None:
        starts, cycle = [], 2
        for _ in rows:
            starts.append(cycle)
            cycle += NM[q] + 2 + (rng.randrange(1, 6) if rng.random() < 0.2 else 0)

    # Reset in the middle of a row; later rows start from the first cycle after it
    begin = end = None
    if reset_row is not None:
        begin = starts[reset_row] + NM[q] // 2
        end = begin + 5
        shift = end - starts[reset_row + 1]
        starts = starts[:reset_row + 1] + [s + shift for s in starts[reset_row + 1:]]

    # Expected output events by cycle; rows cut by the reset give nothing after it begins
    entries_due, done_due = {}, {}
    for n, (row, start) in enumerate(zip(rows, starts)):
        for e, step in enumerate(row["steps"]):
            entries_due[start + 1 + step + out_lag] = (n, e)
        done_due[start + NM[row["q"]] + 2 + out_lag] = n
    if begin is not None:
        cut = {n for n, start in enumerate(starts) if start < begin < start + NM[rows[n]["q"]] + 2 + out_lag}
        assert cut, "the reset meets no row"
        entries_due = {c: v for c, v in entries_due.items() if v[0] not in cut or c <= begin}
        done_due = {c: n for c, n in done_due.items() if n not in cut or c <= begin}
    flushed = set()
    for f in flushes:
        cut = {n for n, start in enumerate(starts) if start <= f < start + NM[rows[n]["q"]] + 2 + out_lag}
        flushed |= cut
        entries_due = {c: v for c, v in entries_due.items() if v[0] not in cut or c <= f}
        done_due = {c: n for c, n in done_due.items() if n not in cut or c <= f}
    assert flushed or not flushes, "the flushes meet no row"
    window = {}
    for n, start in enumerate(starts):
        for c in range(start, start + NM[rows[n]["q"]] + 2):
            window[c] = (n, c - start)

    dut.i_field.value = irb_unit.FIELD_CODE[rows[0]["q"]]
    dut.i_start.value = 0
    await irb_unit.start(dut)
    seen_entries = seen_done = 0
    for cycle in range(max(max(done_due), max(flushes, default=0)) + 6):
        await FallingEdge(dut.i_clk)
        dut.i_flush.value = int(cycle in flushes)
        if begin is not None:
            dut.i_rst_n.value = int(not begin <= cycle < end)
        if cycle in (0, end):
            for bank in range(BANKS):
                length = irb_unit.list_length(lay, irb_unit.lane_value(dut.o_list, bank, lay.list_w))
                assert length == 0, f"bank {bank} holds {length} entries after reset"

        # Entry stream
        if irb_unit.bit(dut.o_ent_valid):
            assert cycle in entries_due, f"cycle {cycle}: unexpected output entry"
            n, e = entries_due[cycle]
            row = rows[n]
            sym_val = dut.o_ent.value.to_unsigned()
            seen = (sym_val >> lay.val_w, sym_val & ((1 << lay.val_w) - 1))
            index = dut.o_ent_idx.value.to_unsigned()
            assert (index, seen) == (e, row["out"][0][e]), (
                f"row {n} {describe(row)}: entry {e} expected {row['out'][0][e]} at step {row['steps'][e]}, "
                f"seen index {index} {seen}")
            bank = irb_unit.unpack_list(lay, irb_unit.lane_value(dut.o_list, row["bank"], lay.list_w))
            assert len(bank[0]) == e + 1 and bank[0][e] == seen, f"row {n}: bank list {bank} after entry {e}"
            seen_entries += 1
        else:
            assert cycle not in entries_due, (
                f"row {entries_due[cycle][0]} {describe(rows[entries_due[cycle][0]])}: "
                f"entry {entries_due[cycle][1]} missing in cycle {cycle}")

        # Row completion
        if irb_unit.bit(dut.o_done):
            assert cycle in done_due, f"cycle {cycle}: unexpected o_done"
            n = done_due[cycle]
            row = rows[n]
            assert dut.o_done_bank.value.to_unsigned() == row["bank"]
            final = irb_unit.unpack_list(lay, irb_unit.lane_value(dut.o_list, row["bank"], lay.list_w))
            assert final == row["out"], f"row {n} {describe(row)}: expected {row['out']}, seen {final}"
            seen_done += 1
        else:
            assert cycle not in done_due, f"row {done_due[cycle]}: o_done missing in cycle {cycle}"

        # Inputs for this cycle
        if cycle in window:
            n, offset = window[cycle]
            row = rows[n]
            a = Msg(row["a"].entries[:visible(row["a_vis"], offset)], row["a"].floor)
            b = Msg(row["b"].entries[:visible(row["b_vis"], offset)], row["b"].floor)
            dut.i_a.value = irb_unit.pack_list(lay, a)
            dut.i_b.value = irb_unit.pack_list(lay, b)
            dut.i_a_bound.value = row["a"].bound_value()
            dut.i_b_bound.value = row["b"].bound_value()
            dut.i_start.value = int(offset == 0 and not (begin is not None and begin <= cycle < end))
            dut.i_field.value = irb_unit.FIELD_CODE[row["q"]]
            dut.i_bank.value = row["bank"]
            dut.i_scale.value = row["scale"]
        else:
            dut.i_a.value = irb_unit.idle_list_word(lay, rng)
            dut.i_b.value = irb_unit.idle_list_word(lay, rng)
            dut.i_a_bound.value = rng.getrandbits(lay.val_w)
            dut.i_b_bound.value = rng.getrandbits(lay.val_w)
            dut.i_start.value = 0
            dut.i_bank.value = rng.randrange(BANKS)
            dut.i_scale.value = rng.getrandbits(6)

    assert seen_done == len(done_due) and seen_entries == len(entries_due)
    assert len(done_due) >= (total // 2 if flushes else total - 2)


def duplicate_meetings(rows, q):
    """Duplicate meetings over the rows, from a replay of the bubble walk that must agree with the model."""
    total = ecn_rounds.Rounds()
    for n, row in enumerate(rows):
        a, b = row["a"], row["b"]
        rounds = ecn_rounds.walk(a.entries, b.entries, q, row["a_vis"], row["b_vis"], 0, a.bound_value(),
                                 b.bound_value())
        out, _ = ecn(a, b, q, row["a_vis"], row["b_vis"], 0)
        assert rounds.entries == out.entries, f"row {n}: the walk replay disagrees with the model"
        total.add(rounds)
    return total


def describe(row):
    return (f"A {irb_unit.as_pair(row['a'])} visible {row['a_vis']}, "
            f"B {irb_unit.as_pair(row['b'])} visible {row['b_vis']}, scale {row['scale']}")


@cocotb.test()
async def gf64_rows(dut):
    rng = random.Random(464)
    await run_rows(dut, 64, [ecn_row(rng, 64) for _ in range(1000)], 464)


@cocotb.test(skip=256 not in irb_unit.sim_fields())
async def gf256_rows(dut):
    rng = random.Random(656)
    await run_rows(dut, 256, [ecn_row(rng, 256) for _ in range(600)], 656)


@cocotb.test()
async def gf64_duplicate_rounds(dut):
    # Ties on a small subspace, so pops that collide come in consecutive steps
    rng = random.Random(5)
    flat = Msg([(s, VMAX[64]) for s in range(NM[64])], VMAX[64])
    rows = []
    for n in range(200):
        a = flat if n % 4 == 0 else subspace_list(rng, 64, rng.choice([2, 4, 8]))
        b = flat if n % 4 == 1 else subspace_list(rng, 64, rng.choice([4, 8, 16]))
        vis = "full" if n % 2 else "producer"
        rows.append(dict(a=a, b=b, a_vis=arrival_steps(rng, len(a), NM[64], vis), b_vis=[0] * len(b)))

    # The stimulus must make duplicates meet in one step and inside the flag lookup's forwarding window
    meetings = duplicate_meetings(rows, 64)
    dut._log.info("duplicates: %d steps with two candidates on one symbol, %d dropped, %d of them forwarded",
                  meetings.same_round, meetings.dropped, meetings.forwarded)
    assert meetings.same_round >= 50 and meetings.forwarded >= 50, "too few duplicate meetings"
    await run_rows(dut, 64, rows, 5)


@cocotb.test(skip=256 not in irb_unit.sim_fields())
async def gf256_duplicate_rounds(dut):
    # The same ties over GF(256), where a flat list is 24 entries long
    rng = random.Random(6)
    flat = Msg([(s, VMAX[256]) for s in range(NM[256])], VMAX[256])
    rows = []
    for n in range(120):
        a = flat if n % 3 == 0 else subspace_list(rng, 256, rng.choice([2, 4, 8, 16]))
        b = flat if n % 3 == 1 else subspace_list(rng, 256, rng.choice([8, 16, 32]))
        vis = "full" if n % 2 else "producer"
        rows.append(dict(a=a, b=b, a_vis=arrival_steps(rng, len(a), NM[256], vis), b_vis=[0] * len(b)))
    meetings = duplicate_meetings(rows, 256)
    dut._log.info("duplicates: %d steps with two candidates on one symbol, %d dropped, %d of them forwarded",
                  meetings.same_round, meetings.dropped, meetings.forwarded)
    assert meetings.same_round >= 30 and meetings.forwarded >= 30, "too few duplicate meetings"
    await run_rows(dut, 256, rows, 6)


@cocotb.test()
async def flush_in_row(dut):
    # A row flushed at every cycle up to its last output, then a row of the other field three cycles later
    out_lag = 3 + (2 if scaled_build() else 0)
    pairs = [(64, 256), (256, 64)] if 256 in irb_unit.sim_fields() else [(64, 64)]
    plan, flushes = irb_unit.flush_plan(pairs, lambda q: NM[q] + 2 + out_lag, lambda q: NM[q] + 2)
    rng = random.Random(22)
    rows = []
    for _, q in plan:
        row = ecn_row(rng, q)
        row["q"] = q
        rows.append(row)
    await run_rows(dut, 64, rows, 22, starts=[c for c, _ in plan], flushes=flushes)


@cocotb.test()
async def gf64_reset_in_row(dut):
    rng = random.Random(21)
    await run_rows(dut, 64, [ecn_row(rng, 64) for _ in range(40)], 21, reset_row=20)


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_ecn(build):
    irb_unit.run("irb_ecn", build, "test_ecn")


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_ecn_scaled(build):
    irb_unit.run("irb_ecn", build, "test_ecn", parameters={"SCALED": 1}, variant="scaled",
                 extra_env={"IRB_ECN_SCALED": "1"})
