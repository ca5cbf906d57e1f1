# irb_vnu_back against the model
import random

import cocotb
import pytest

import irb_unit
from irb_unit import NM, T_ROW, VMAX
from irbmodel.gf import inv, mul
from irbmodel.lists import Msg
from irbmodel.vnu import vnu_back


def edge(rng, q, n):
    nm = NM[q]
    hinv = rng.randrange(1, q)
    h = inv(q, hinv)
    kind = n % 10

    # Full extrinsic in value order
    if kind == 0:
        ext = Msg([(s, VMAX[q]) for s in range(nm)], VMAX[q])
    else:
        ext = irb_unit.random_list(rng, q, irb_unit.random_length(rng, q), irb_unit.random_kind(rng))

    # Check node output, in the permuted domain
    if kind == 0:
        msg = irb_unit.random_list(rng, q, nm, "flat", order="stream")
    elif kind == 1:
        msg = irb_unit.random_list(rng, q, 1, "spread")
    else:
        msg = irb_unit.random_list(rng, q, irb_unit.random_length(rng, q), irb_unit.random_kind(rng),
                                   order="stream")

    # Let part of the message land on the extrinsic's symbols
    share = rng.choice([0.0, 0.3, 0.7, 1.0])
    targets = [mul(q, h, s) for s, _ in ext.entries]
    entries = list(msg.entries)
    taken = {s for s, _ in entries}
    for i in range(len(entries)):
        free = [s for s in targets if s not in taken]
        if free and rng.random() < share:
            new = rng.choice(free)
            taken.discard(entries[i][0])
            taken.add(new)
            entries[i] = (new, entries[i][1])
    msg = Msg(entries, msg.floor)
    return dict(ext=ext, msg=msg, hinv=hinv)


async def run_field(dut, q, total, seed, reset_index=None):
    lay = irb_unit.current_layout()
    irb_unit.check_width(dut.i_ext, lay.list_w)
    rng = random.Random(seed)
    items = [edge(rng, q, n) for n in range(total)]
    for item in items:
        item["post"], item["new"], item["dec"] = vnu_back(item["ext"], item["msg"], item["hinv"], q)
    assert any(item["post"].floor == VMAX[q] for item in items)

    def drive(item):
        dut.i_ext.value = irb_unit.pack_list(lay, item["ext"])
        dut.i_msg.value = irb_unit.pack_list(lay, item["msg"])
        dut.i_hinv.value = item["hinv"]

    def idle():
        dut.i_ext.value = irb_unit.idle_list_word(lay, rng)
        dut.i_msg.value = irb_unit.idle_list_word(lay, rng)
        dut.i_hinv.value = rng.getrandbits(lay.sym_w)

    def check(item, n):
        case = (f"edge {n}: ext {irb_unit.as_pair(item['ext'])}, msg {irb_unit.as_pair(item['msg'])}, "
                f"hinv {item['hinv']}")
        for name, port in (("post", dut.o_post), ("new", dut.o_msg)):
            seen = irb_unit.unpack_list(lay, port.value)
            expected = irb_unit.as_pair(item[name])
            assert seen == expected, f"{case}: {name} expected {expected}, seen {seen}"
        seen_dec = dut.o_dec.value.to_unsigned()
        assert seen_dec == item["dec"], f"{case}: decision expected {item['dec']}, seen {seen_dec}"

    dut.i_field.value = irb_unit.FIELD_CODE[q]
    await irb_unit.start(dut)
    cycles = irb_unit.schedule(rng, total, T_ROW[q])
    reset = None
    if reset_index is not None:
        cycles, reset = irb_unit.reset_in_flight(cycles, irb_unit.vnu_back_lat(q), reset_index, 5)
    await irb_unit.stream(dut, items, cycles, irb_unit.vnu_back_lat(q), drive, idle, check, reset)


def flush_pairs():
    """Field of the flushed edges and of the edges after the flush: the other field where the build has two."""
    fields = irb_unit.sim_fields()
    return [(64, 256), (256, 64)] if 256 in fields else [(64, 64)]


@cocotb.test()
async def flush_in_flight(dut):
    lay = irb_unit.current_layout()
    rng = random.Random(266)
    plan, flushes = irb_unit.flush_plan(flush_pairs(), irb_unit.vnu_back_lat, T_ROW.get)
    items = []
    for n, (_, q) in enumerate(plan):
        item = edge(rng, q, n)
        item["q"], item["lat"] = q, irb_unit.vnu_back_lat(q)
        item["post"], item["new"], item["dec"] = vnu_back(item["ext"], item["msg"], item["hinv"], q)
        items.append(item)

    def drive(item):
        dut.i_field.value = irb_unit.FIELD_CODE[item["q"]]
        dut.i_ext.value = irb_unit.pack_list(lay, item["ext"])
        dut.i_msg.value = irb_unit.pack_list(lay, item["msg"])
        dut.i_hinv.value = item["hinv"]

    def idle():
        dut.i_ext.value = irb_unit.idle_list_word(lay, rng)
        dut.i_msg.value = irb_unit.idle_list_word(lay, rng)
        dut.i_hinv.value = rng.getrandbits(lay.sym_w)

    def check(item, n):
        for name, port in (("post", dut.o_post), ("new", dut.o_msg)):
            seen = irb_unit.unpack_list(lay, port.value)
            expected = irb_unit.as_pair(item[name])
            assert seen == expected, f"GF({item['q']}) edge {n} {name}: expected {expected}, seen {seen}"
        seen_dec = dut.o_dec.value.to_unsigned()
        assert seen_dec == item["dec"], f"GF({item['q']}) edge {n}: decision expected {item['dec']}, seen {seen_dec}"

    dut.i_field.value = irb_unit.FIELD_CODE[plan[0][1]]
    await irb_unit.start(dut)
    dropped = await irb_unit.stream_flush(dut, items, [c for c, _ in plan], flushes, drive, idle, check)
    dut._log.info("%d edges, %d flushes, %d edges dropped", len(items), len(flushes), len(dropped))


@cocotb.test()
async def gf64_edges(dut):
    await run_field(dut, 64, 1200, 264)


@cocotb.test()
async def gf64_reset_in_flight(dut):
    await run_field(dut, 64, 60, 265, reset_index=30)


@cocotb.test(skip=256 not in irb_unit.sim_fields())
async def gf256_edges(dut):
    await run_field(dut, 256, 800, 456)


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_vnu_back(build):
    irb_unit.run("irb_vnu_back", build, "test_vnu_back")
