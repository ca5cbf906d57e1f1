# irb_vnu_front against the model
import random

import cocotb
import pytest

import irb_unit
from irb_unit import NM, T_ROW, VMAX
from irbmodel.chan import chan_list
from irbmodel.lists import Msg
from irbmodel.vnu import vnu_front

OFFSETS = [8, 1, 3, 0, 255]


def overlap(rng, msg, symbols, share):
    """Replaces about `share` of msg's symbols with symbols from `symbols`, keeping them distinct."""
    entries = list(msg.entries)
    taken = {sym for sym, _ in entries}
    for i in range(len(entries)):
        if rng.random() < share:
            choices = [s for s in symbols if s not in taken]
            if choices:
                new = rng.choice(choices)
                taken.discard(entries[i][0])
                taken.add(new)
                entries[i] = (new, entries[i][1])
    return Msg(entries, msg.floor)


def channel_post(rng, q):
    m = irb_unit.MBITS[q]
    count = rng.randint(0, 4)
    sums = [max(-512, min(511, round(rng.gauss(0, 40 * max(count, 1))))) for _ in range(m)]
    p, dmax = (8, 40) if q == 64 else (9, 70)
    msg, _ = chan_list(sums, count, rng.random() < 0.05, q, p, dmax)
    return msg


def edge(rng, q, n):
    nm = NM[q]
    kind = n % 8

    # Posterior or first-touch channel list
    if kind == 0:
        post = channel_post(rng, q)
    elif kind == 1:
        # Peaked posterior whose mean sits above every entry but the first
        low = rng.randrange(0, VMAX[q] // 2)
        post = Msg([(s, VMAX[q] if i == 0 else low) for i, s in enumerate(rng.sample(range(q), nm))], low)
    else:
        post = irb_unit.random_list(rng, q, irb_unit.random_length(rng, q), irb_unit.random_kind(rng))

    # Old message, empty in the first iteration
    if rng.random() < 0.3:
        old = None
    else:
        length = irb_unit.random_length(rng, q)
        old = irb_unit.random_list(rng, q, length, irb_unit.random_kind(rng), order="stream")
        old = overlap(rng, old, [s for s, _ in post.entries], rng.choice([0.2, 0.6, 1.0]))

    offset = rng.choice(OFFSETS + [rng.randrange(256)])
    if kind == 1:
        offset = rng.choice([0, 1, 3])
    h = rng.randrange(1, q)
    return dict(post=post, old=old, h=h, offset=offset)


async def run_field(dut, q, total, seed, reset_index=None):
    lay = irb_unit.current_layout()
    irb_unit.check_width(dut.i_post, lay.list_w)
    rng = random.Random(seed)
    items = [edge(rng, q, n) for n in range(total)]
    one_entry = 0
    for item in items:
        item["trunc"], item["ext"] = vnu_front(item["post"], item["old"], item["h"], q, item["offset"])
        one_entry += len(item["trunc"]) == 1 and len(item["ext"]) > 1
    assert one_entry >= total // 20, f"only {one_entry} edges truncate to one entry"

    def drive(item):
        dut.i_post.value = irb_unit.pack_list(lay, item["post"])
        dut.i_old.value = irb_unit.pack_list(lay, item["old"] or Msg([], 0))
        dut.i_h.value = item["h"]
        dut.i_offset.value = item["offset"]

    def idle():
        dut.i_post.value = irb_unit.idle_list_word(lay, rng)
        dut.i_old.value = irb_unit.idle_list_word(lay, rng)
        dut.i_h.value = rng.getrandbits(lay.sym_w)
        dut.i_offset.value = rng.getrandbits(8)

    def check(item, n):
        for name, port in (("trunc", dut.o_trunc), ("ext", dut.o_ext)):
            seen = irb_unit.unpack_list(lay, port.value)
            expected = irb_unit.as_pair(item[name])
            assert seen == expected, (
                f"edge {n} {name}: post {irb_unit.as_pair(item['post'])}, "
                f"old {item['old'] and irb_unit.as_pair(item['old'])}, h {item['h']}, c {item['offset']}: "
                f"expected {expected}, seen {seen}")

    dut.i_field.value = irb_unit.FIELD_CODE[q]
    await irb_unit.start(dut)
    cycles = irb_unit.schedule(rng, total, T_ROW[q])
    reset = None
    if reset_index is not None:
        cycles, reset = irb_unit.reset_in_flight(cycles, irb_unit.vnu_front_lat(q), reset_index, 5)
    await irb_unit.stream(dut, items, cycles, irb_unit.vnu_front_lat(q), drive, idle, check, reset)


def flush_pairs():
    """Field of the flushed edges and of the edges after the flush: the other field where the build has two."""
    fields = irb_unit.sim_fields()
    return [(64, 256), (256, 64)] if 256 in fields else [(64, 64)]


@cocotb.test()
async def flush_in_flight(dut):
    lay = irb_unit.current_layout()
    rng = random.Random(166)
    plan, flushes = irb_unit.flush_plan(flush_pairs(), irb_unit.vnu_front_lat, T_ROW.get)
    items = []
    for n, (_, q) in enumerate(plan):
        item = edge(rng, q, n)
        item["q"], item["lat"] = q, irb_unit.vnu_front_lat(q)
        item["trunc"], item["ext"] = vnu_front(item["post"], item["old"], item["h"], q, item["offset"])
        items.append(item)

    def drive(item):
        dut.i_field.value = irb_unit.FIELD_CODE[item["q"]]
        dut.i_post.value = irb_unit.pack_list(lay, item["post"])
        dut.i_old.value = irb_unit.pack_list(lay, item["old"] or Msg([], 0))
        dut.i_h.value = item["h"]
        dut.i_offset.value = item["offset"]

    def idle():
        dut.i_post.value = irb_unit.idle_list_word(lay, rng)
        dut.i_old.value = irb_unit.idle_list_word(lay, rng)
        dut.i_h.value = rng.getrandbits(lay.sym_w)
        dut.i_offset.value = rng.getrandbits(8)

    def check(item, n):
        for name, port in (("trunc", dut.o_trunc), ("ext", dut.o_ext)):
            seen = irb_unit.unpack_list(lay, port.value)
            expected = irb_unit.as_pair(item[name])
            assert seen == expected, f"GF({item['q']}) edge {n} {name}: expected {expected}, seen {seen}"

    dut.i_field.value = irb_unit.FIELD_CODE[plan[0][1]]
    await irb_unit.start(dut)
    dropped = await irb_unit.stream_flush(dut, items, [c for c, _ in plan], flushes, drive, idle, check)
    dut._log.info("%d edges, %d flushes, %d edges dropped", len(items), len(flushes), len(dropped))


@cocotb.test()
async def gf64_edges(dut):
    await run_field(dut, 64, 1200, 164)


@cocotb.test()
async def gf64_reset_in_flight(dut):
    await run_field(dut, 64, 60, 165, reset_index=30)


@cocotb.test(skip=256 not in irb_unit.sim_fields())
async def gf256_edges(dut):
    await run_field(dut, 256, 800, 356)


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_vnu_front(build):
    irb_unit.run("irb_vnu_front", build, "test_vnu_front")
