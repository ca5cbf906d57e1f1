# irb_cnu against the model, every row weight under every table dc_max
import random

import cocotb
import pytest

import ecn_rounds
import irb_unit
from irb_unit import NM, T_ROW, VMAX
from irbmodel.cnu import cnu
from irbmodel.lists import Msg
from irbmodel.vnu import vnu_front

SCALES = [29, 32, 24, 31, 16]


def input_list(rng, q, style):
    nm = NM[q]
    if style == "one":
        return irb_unit.random_list(rng, q, 1, "spread", order="shuffled_ties")
    if style == "flat":
        return irb_unit.random_list(rng, q, nm, "flat", order="shuffled_ties")
    if style == "subspace":
        # Symbols from a small subspace, so pairs collide on one output symbol within a few steps
        size = rng.choice([4, 8, 16])
        length = rng.randint(1, min(nm, size))
        symbols = rng.sample(range(size), length)
        values = sorted([VMAX[q]] + [rng.choice([VMAX[q], VMAX[q] - 1, VMAX[q] - 5]) for _ in range(length - 1)],
                        reverse=True)
        return Msg(list(zip(symbols, values)), max(0, values[-1] - rng.randrange(3)))
    if style == "vnu":
        # What the VNU front sends: a posterior less an old message, truncated by mu and permuted
        post = irb_unit.random_list(rng, q, nm, irb_unit.random_kind(rng))
        old = irb_unit.random_list(rng, q, irb_unit.random_length(rng, q), "spread", order="stream")
        trunc, _ = vnu_front(post, old, rng.randrange(1, q), q, rng.choice([1, 3, 8, 40]))
        return trunc
    length = irb_unit.random_length(rng, q)
    return irb_unit.random_list(rng, q, length, irb_unit.random_kind(rng), order="shuffled_ties")


def row(rng, q, dc):
    style = rng.choice(["mixed", "mixed", "mixed", "vnu", "vnu", "subspace", "short", "flat"])
    lists = []
    for _ in range(dc):
        if style == "mixed":
            lists.append(input_list(rng, q, rng.choice(["random"] * 5 + ["vnu", "one", "flat", "subspace"])))
        elif style == "short":
            lists.append(input_list(rng, q, rng.choice(["one", "random"])))
        else:
            lists.append(input_list(rng, q, style))
    return lists


async def run_field(dut, q, rows_per_weight, seed, reset_index=None, corners=False):
    lay = irb_unit.current_layout()
    assert irb_unit.lane_count(dut.i_lists, lay.list_w) == lay.dc_max
    assert irb_unit.lane_count(dut.o_lists, lay.list_w) == lay.dc_max
    rng = random.Random(seed)
    dut.i_field.value = irb_unit.FIELD_CODE[q]
    dut.i_dc_max.value = lay.dc_max
    dut.i_scale.value = SCALES[0]
    dut.i_dc.value = 3
    await irb_unit.start(dut)

    # One job per table dc_max; its rows take every weight up to it
    meetings = ecn_rounds.Rounds()
    one_entry = 0
    for dc_max in range(3, lay.dc_max + 1):
        scale = rng.choice(SCALES)
        items = []
        for dc in range(3, dc_max + 1):
            items += [dict(dc=dc, lists=row(rng, q, dc)) for _ in range(rows_per_weight)]
        rng.shuffle(items)
        for item in items:
            item["out"] = [irb_unit.as_pair(msg) for msg in cnu(item["lists"], q, scale)]
            if corners:
                outputs, rounds = ecn_rounds.check_node([(msg.entries, msg.floor) for msg in item["lists"]], q)
                assert [[sym for sym, _ in out] for out in outputs] == [[sym for sym, _ in out[0]] for out in
                                                                        item["out"]], "the walk replay disagrees"
                meetings.add(rounds)
                one_entry += sum(len(msg) == 1 for msg in item["lists"])

        def drive(item):
            dut.i_dc.value = item["dc"]
            words = [irb_unit.pack_list(lay, msg) for msg in item["lists"]]
            words += [irb_unit.idle_list_word(lay, rng) for _ in range(lay.dc_max - item["dc"])]
            irb_unit.lanes_set(dut.i_lists, words, lay.list_w)

        def idle():
            dut.i_dc.value = rng.randint(3, lay.dc_max)
            irb_unit.lanes_set(dut.i_lists, [irb_unit.idle_list_word(lay, rng) for _ in range(lay.dc_max)],
                               lay.list_w)

        def check(item, n, dc_max=dc_max, scale=scale):
            for k in range(item["dc"], lay.dc_max):
                length = irb_unit.list_length(lay, irb_unit.lane_value(dut.o_lists, k, lay.list_w))
                assert length == 0, f"dc_max {dc_max} row {n} (dc {item['dc']}): lane {k} holds {length} entries"
            for k in range(item["dc"]):
                seen = irb_unit.unpack_list(lay, irb_unit.lane_value(dut.o_lists, k, lay.list_w))
                assert seen == item["out"][k], (
                    f"dc_max {dc_max} scale {scale} row {n} (dc {item['dc']}) lane {k}: inputs "
                    f"{[irb_unit.as_pair(msg) for msg in item['lists']]}: expected {item['out'][k]}, seen {seen}")

        dut.i_dc_max.value = dc_max
        dut.i_scale.value = scale
        latency = irb_unit.cnu_lat(q, dc_max)
        cycles = irb_unit.schedule(rng, len(items), T_ROW[q], back_to_back=0.8)
        reset = None
        if reset_index is not None and dc_max == lay.dc_max:
            cycles, reset = irb_unit.reset_in_flight(cycles, latency, reset_index, 5)
        await irb_unit.stream(dut, items, cycles, latency, drive, idle, check, reset)

    # The rows must reach one-entry inputs and duplicates meeting inside the streaming network
    if corners:
        dut._log.info("%d one-entry inputs, %d steps with two candidates on one symbol, %d duplicates inside the "
                      "forwarding window", one_entry, meetings.same_round, meetings.forwarded)
        assert one_entry > 0 and meetings.same_round > 0 and meetings.forwarded > 0, "a corner was not reached"


def flush_pairs(dc_max):
    """(field, dc_max) of the flushed rows and of the rows after the flush: the other row weight, and
    the other field where the build has two."""
    if 256 in irb_unit.sim_fields():
        return [((256, dc_max), (64, 3)), ((64, 3), (256, dc_max)), ((64, dc_max), (256, 4))]
    return [((64, dc_max), (64, 3)), ((64, 3), (64, dc_max))]


@cocotb.test()
async def flush_in_flight(dut):
    lay = irb_unit.current_layout()
    rng = random.Random(366)
    plan, flushes = irb_unit.flush_plan(flush_pairs(lay.dc_max), lambda kind: irb_unit.cnu_lat(*kind),
                                        lambda kind: T_ROW[kind[0]])
    items = []
    for _, (q, dc_max) in plan:
        dc = rng.choice([3, dc_max, rng.randint(3, dc_max)])
        scale = rng.choice(SCALES)
        lists = row(rng, q, dc)
        items.append(dict(q=q, dc_max=dc_max, dc=dc, scale=scale, lists=lists, lat=irb_unit.cnu_lat(q, dc_max),
                          out=[irb_unit.as_pair(msg) for msg in cnu(lists, q, scale)]))

    def drive(item):
        dut.i_field.value = irb_unit.FIELD_CODE[item["q"]]
        dut.i_dc_max.value = item["dc_max"]
        dut.i_scale.value = item["scale"]
        dut.i_dc.value = item["dc"]
        words = [irb_unit.pack_list(lay, msg) for msg in item["lists"]]
        words += [irb_unit.idle_list_word(lay, rng) for _ in range(lay.dc_max - item["dc"])]
        irb_unit.lanes_set(dut.i_lists, words, lay.list_w)

    def idle():
        dut.i_dc.value = rng.randint(3, lay.dc_max)
        irb_unit.lanes_set(dut.i_lists, [irb_unit.idle_list_word(lay, rng) for _ in range(lay.dc_max)], lay.list_w)

    def check(item, n):
        case = f"GF({item['q']}) dc_max {item['dc_max']} row {n} (dc {item['dc']})"
        for k in range(item["dc"], lay.dc_max):
            length = irb_unit.list_length(lay, irb_unit.lane_value(dut.o_lists, k, lay.list_w))
            assert length == 0, f"{case}: lane {k} holds {length} entries"
        for k in range(item["dc"]):
            seen = irb_unit.unpack_list(lay, irb_unit.lane_value(dut.o_lists, k, lay.list_w))
            assert seen == item["out"][k], f"{case} lane {k}: expected {item['out'][k]}, seen {seen}"

    dut.i_field.value = irb_unit.FIELD_CODE[plan[0][1][0]]
    dut.i_dc_max.value = plan[0][1][1]
    dut.i_scale.value = SCALES[0]
    dut.i_dc.value = 3
    await irb_unit.start(dut)
    dropped = await irb_unit.stream_flush(dut, items, [c for c, _ in plan], flushes, drive, idle, check)
    dut._log.info("%d rows, %d flushes, %d rows dropped", len(items), len(flushes), len(dropped))


@cocotb.test()
async def gf64_rows(dut):
    await run_field(dut, 64, 30, 364, corners=True)


@cocotb.test()
async def gf64_reset_in_flight(dut):
    await run_field(dut, 64, 6, 365, reset_index=10)


@cocotb.test(skip=256 not in irb_unit.sim_fields())
async def gf256_rows(dut):
    await run_field(dut, 256, 20, 556, corners=True)


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_cnu(build):
    irb_unit.run("irb_cnu", build, "test_cnu")
