# irb_chan against the model and against sorting all q symbols
import random
from fractions import Fraction

import cocotb
import pytest

import irb_unit
from irb_unit import MBITS, NM, T_ROW, VMAX
from irbmodel.chan import chan_list, chan_par

PARAMS = {64: [(8, 40), (8, 56)], 256: [(9, 70), (9, 90)]}
AMP = 32
CHAN_FLOOR_OFFSET = {64: 16, 256: 32}


def saturate(value):
    return max(-512, min(511, value))


# Direct evaluation, independent of the model

def direct_list(sums, count, shortened, q, p, dmax):
    """Sorts every symbol by (distance, rank mask) with distances from the per-bit formula."""
    m, nm, vmax = MBITS[q], NM[q], VMAX[q]
    if shortened:
        return [(0, vmax)], 0, 0
    if count == 0:
        return [(x, vmax) for x in range(nm)], vmax, 0

    hd = sum(1 << i for i in range(m) if sums[i] > 0)
    dmax_k = count * count * dmax * AMP * AMP
    recip = int(Fraction((2**p - 1) * 2**24, dmax_k))

    def distance(x):
        return sum((sums[i] - count * AMP * (2 * ((x >> i) & 1) - 1)) ** 2 for i in range(m))

    def possibility(x):
        return ((dmax_k - min(distance(x), dmax_k)) * recip) >> 24

    # Flip ranks by (|Y|, bit index)
    ranking = sorted(range(m), key=lambda i: (abs(sums[i]), i))
    rank = {bit: r for r, bit in enumerate(ranking)}

    def key(x):
        flips = x ^ hd
        return distance(x), sum(1 << rank[i] for i in range(m) if (flips >> i) & 1)

    order = sorted(range(q), key=key)[:nm + 1]
    values = [possibility(x) for x in order]
    shift = vmax - values[0]
    floor = max(values[nm] + shift - CHAN_FLOOR_OFFSET[q], 0)
    return [(x, v + shift) for x, v in zip(order[:nm], values[:nm])], floor, hd


# Stimulus

def noisy_sums(rng, m, count, sigma):
    sums = []
    for _ in range(m):
        bit = rng.randrange(2)
        total = sum(round((2 * bit - 1) * AMP + rng.gauss(0, sigma)) for _ in range(count))
        sums.append(saturate(total))
    return sums


def symbols(rng, q, total):
    m = MBITS[q]
    items = []
    kinds = ["noisy", "noisy", "coarse", "saturated", "zero", "punctured", "shortened", "weak", "ties"]
    for n in range(total):
        kind = kinds[n % len(kinds)]
        count = rng.randint(1, 15)
        shortened = False
        if kind == "noisy":
            sums = noisy_sums(rng, m, count, rng.choice([8, 20, 40]))
        elif kind == "coarse":
            sums = [rng.choice([-40, -8, -1, 0, 1, 8, 40]) for _ in range(m)]
        elif kind == "saturated":
            count = rng.choice([1, 8, 15])
            sums = [rng.choice([-512, 511, -511, rng.randrange(-512, 512)]) for _ in range(m)]
        elif kind == "zero":
            sums = [0] * m
        elif kind == "punctured":
            count = 0
            sums = [rng.randrange(-512, 512) for _ in range(m)]
        elif kind == "shortened":
            shortened = True
            count = rng.randint(0, 15)
            sums = [rng.randrange(-512, 512) for _ in range(m)]
        elif kind == "weak":
            # Nearly erased at the top count, so many flips cost almost nothing
            count = 15
            sums = [rng.choice([-3, 0, 2]) for _ in range(m)]
        else:
            magnitude = rng.randrange(0, 200)
            sums = [rng.choice([-magnitude, magnitude, -magnitude + 1]) for _ in range(m)]
        p, dmax = rng.choice(PARAMS[q])
        items.append(dict(q=q, sums=sums, count=count, shortened=shortened, p=p, dmax=dmax))
    return items


async def run_field(dut, q, total, seed, reset_index=None):
    lay = irb_unit.current_layout()
    irb_unit.check_width(dut.o_list, lay.list_w)
    rng = random.Random(seed)
    items = symbols(rng, q, total)
    for item in items:
        model, hd = chan_list(item["sums"], item["count"], item["shortened"], q, item["p"], item["dmax"])
        entries, floor, direct_hd = direct_list(item["sums"], item["count"], item["shortened"], q,
                                                item["p"], item["dmax"])
        item["expected"], item["hd"] = irb_unit.as_pair(model), hd
        assert item["expected"] == (entries, floor) and hd == direct_hd, (
            f"model and direct sort disagree on {item}: direct {(entries, floor)}, hd {direct_hd}")

    def drive(item):
        sums = item["sums"] + [0] * (irb_unit.MBITS_MAX - len(item["sums"]))
        dut.i_samples.value = irb_unit.pack_samples(sums, item["count"], item["shortened"])
        dut.i_par.value = irb_unit.pack_chan_par(*chan_par(item["p"], item["dmax"], item["count"]))

    def idle():
        dut.i_samples.value = rng.getrandbits(len(dut.i_samples))
        dut.i_par.value = rng.getrandbits(len(dut.i_par))

    def check(item, n):
        seen = irb_unit.unpack_list(lay, dut.o_list.value)
        seen_hd = dut.o_hd.value.to_unsigned()
        assert seen == item["expected"], \
            f"symbol {n} {item}: list expected {item['expected']}, seen {seen}"
        assert seen_hd == item["hd"], f"symbol {n} {item}: hd expected {item['hd']}, seen {seen_hd}"

    dut.i_field.value = irb_unit.FIELD_CODE[q]
    await irb_unit.start(dut)
    cycles = irb_unit.schedule(rng, total, T_ROW[q])
    reset = None
    if reset_index is not None:
        cycles, reset = irb_unit.reset_in_flight(cycles, irb_unit.chan_lat(q), reset_index, 5)
    await irb_unit.stream(dut, items, cycles, irb_unit.chan_lat(q), drive, idle, check, reset)


def flush_pairs():
    """Field of the flushed symbols and of the symbols after the flush: the other field where the build has two."""
    fields = irb_unit.sim_fields()
    return [(64, 256), (256, 64)] if 256 in fields else [(64, 64)]


@cocotb.test()
async def flush_in_flight(dut):
    lay = irb_unit.current_layout()
    rng = random.Random(66)
    plan, flushes = irb_unit.flush_plan(flush_pairs(), irb_unit.chan_lat, T_ROW.get)
    items = []
    for _, q in plan:
        item = symbols(rng, q, rng.randint(1, 9))[-1]
        model, hd = chan_list(item["sums"], item["count"], item["shortened"], q, item["p"], item["dmax"])
        item["expected"], item["hd"], item["lat"] = irb_unit.as_pair(model), hd, irb_unit.chan_lat(q)
        items.append(item)

    def drive(item):
        dut.i_field.value = irb_unit.FIELD_CODE[item["q"]]
        sums = item["sums"] + [0] * (irb_unit.MBITS_MAX - len(item["sums"]))
        dut.i_samples.value = irb_unit.pack_samples(sums, item["count"], item["shortened"])
        dut.i_par.value = irb_unit.pack_chan_par(*chan_par(item["p"], item["dmax"], item["count"]))

    def idle():
        dut.i_samples.value = rng.getrandbits(len(dut.i_samples))
        dut.i_par.value = rng.getrandbits(len(dut.i_par))

    def check(item, n):
        seen = irb_unit.unpack_list(lay, dut.o_list.value)
        seen_hd = dut.o_hd.value.to_unsigned()
        assert seen == item["expected"], f"symbol {n} {item}: list expected {item['expected']}, seen {seen}"
        assert seen_hd == item["hd"], f"symbol {n} {item}: hd expected {item['hd']}, seen {seen_hd}"

    dut.i_field.value = irb_unit.FIELD_CODE[plan[0][1]]
    await irb_unit.start(dut)
    dropped = await irb_unit.stream_flush(dut, items, [c for c, _ in plan], flushes, drive, idle, check)
    dut._log.info("%d symbols, %d flushes, %d symbols dropped", len(items), len(flushes), len(dropped))


@cocotb.test()
async def gf64_lists(dut):
    await run_field(dut, 64, 1200, 64)


@cocotb.test()
async def gf64_reset_in_flight(dut):
    await run_field(dut, 64, 60, 65, reset_index=30)


@cocotb.test(skip=256 not in irb_unit.sim_fields())
async def gf256_lists(dut):
    await run_field(dut, 256, 800, 256)


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_chan(build):
    irb_unit.run("irb_chan", build, "test_chan")
