# irb_chan against the model and against sorting all q symbols
import random
from fractions import Fraction

import cocotb
import pytest

import irb_unit
import qam_unit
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
    dut.i_mod.value = qam_unit.BPSK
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
    dut.i_mod.value = qam_unit.BPSK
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


# Symbol-level demapping

def qam_expected(item):
    """Model list and hard decision of a symbol of any modulation, held to the direct sort."""
    q, mod = item["q"], item["mod"]
    msg, hd = chan_list(item["sums"], item["count"], item["shortened"], q, item["p"], item["dmax"], mod)
    model = irb_unit.as_pair(msg)
    direct, direct_hd = qam_unit.direct_list(item["sums"], item["count"], item["shortened"], q, mod, item["p"],
                                             item["dmax"])
    assert (model, hd) == (direct, direct_hd), (
        f"model and direct sort disagree on {item}: model {model} hd {hd}, direct {direct} hd {direct_hd}")
    return model, hd


def bpsk_items(rng, q, total):
    items = symbols(rng, q, total)
    for item in items:
        item["mod"] = qam_unit.BPSK
    return items


def describe(item):
    return (f"{qam_unit.MOD_NAME[item['mod']]} GF({item['q']}) sums {item['sums']} count {item['count']} "
            f"shortened {int(item['shortened'])} p {item['p']} dmax {item['dmax']}")


class QamDriver:
    """Drives irb_chan with symbols of any field and modulation and checks list, floor, length and o_hd."""

    def __init__(self, dut, rng):
        self.dut, self.rng = dut, rng
        self.lay = irb_unit.current_layout()
        self.mod_w = len(dut.i_mod)
        self.seen = []

    def prepare(self, items, lat=False):
        for item in items:
            item["expected"], item["hd"] = qam_expected(item)
            if lat:
                item["lat"] = irb_unit.chan_lat(item["q"])

    def drive(self, item):
        dut = self.dut
        dut.i_field.value = irb_unit.FIELD_CODE[item["q"]]
        dut.i_mod.value = item["mod"]
        dut.i_samples.value = qam_unit.pack_samples(item["sums"], item["count"], item["shortened"], item["mod"])
        dut.i_par.value = irb_unit.pack_chan_par(*chan_par(item["p"], item["dmax"], item["count"]))

    def idle(self):
        dut, rng = self.dut, self.rng
        dut.i_mod.value = rng.getrandbits(self.mod_w)
        dut.i_samples.value = rng.getrandbits(len(dut.i_samples))
        dut.i_par.value = rng.getrandbits(len(dut.i_par))

    def check(self, item, n):
        seen = irb_unit.unpack_list(self.lay, self.dut.o_list.value)
        seen_hd = self.dut.o_hd.value.to_unsigned()
        want, floor = item["expected"]
        assert len(seen[0]) == len(want), (
            f"symbol {n} {describe(item)}: length {len(seen[0])}, expected {len(want)}")
        assert seen == item["expected"], \
            f"symbol {n} {describe(item)}: list expected {item['expected']}, seen {seen}"
        assert seen_hd == item["hd"], f"symbol {n} {describe(item)}: hd expected {item['hd']}, seen {seen_hd}"
        self.seen.append((item["q"], item["mod"]))


def qam_fields():
    return [(q, mod) for q in irb_unit.sim_fields() for mod in qam_unit.mods_of(q) if mod != qam_unit.BPSK]


async def run_qam(dut, q, per_count, bpsk, seed):
    """Every count of every QAM modulation of the field, with BPSK symbols interleaved."""
    rng = random.Random(seed)
    driver = QamDriver(dut, rng)
    items = []
    for mod in qam_unit.mods_of(q):
        if mod != qam_unit.BPSK:
            items += qam_unit.every_count_symbols(rng, q, mod, per_count)
    items += bpsk_items(rng, q, bpsk)
    rng.shuffle(items)
    driver.prepare(items)
    dut.i_field.value = irb_unit.FIELD_CODE[q]
    await irb_unit.start(dut)
    cycles = irb_unit.schedule(rng, len(items), T_ROW[q])
    await irb_unit.stream(dut, items, cycles, irb_unit.chan_lat(q), driver.drive, driver.idle, driver.check)
    kinds = {(item["mod"], item["count"]) for item in items}
    assert len(driver.seen) == len(items) and len(kinds) == 16 * len(qam_unit.mods_of(q)), kinds


@cocotb.test()
async def qam_gf64_lists(dut):
    await run_qam(dut, 64, 16, 150, 1640)


@cocotb.test(skip=256 not in irb_unit.sim_fields())
async def qam_gf256_lists(dut):
    await run_qam(dut, 256, 16, 100, 2560)


@cocotb.test()
async def qam_latency_and_rate(dut):
    """Measures the latency and the input spacing of every field and modulation of the build.

    Each run has a lone symbol, then a burst of symbols exactly T_row apart, each checked against the model.
    """
    from cocotb.triggers import FallingEdge

    rng = random.Random(77)
    driver = QamDriver(dut, rng)
    dut.i_field.value = 0
    await irb_unit.start(dut)
    runs = [(q, mod) for q in irb_unit.sim_fields() for mod in qam_unit.mods_of(q)]
    figures = []
    for q, mod in runs:
        burst = 12
        kinds = [kind for kind in qam_unit.QAM_KINDS]
        if mod == qam_unit.BPSK:
            items = bpsk_items(rng, q, burst + 1)
        else:
            items = [qam_unit.qam_symbol(rng, q, mod, kinds[n % len(kinds)]) for n in range(burst + 1)]
        driver.prepare(items)
        starts = [2] + [irb_unit.chan_lat(q) + 12 + n * T_ROW[q] for n in range(burst)]
        window = starts[-1] + 2 * irb_unit.chan_lat(q)
        outputs = []
        for cycle in range(window):
            await FallingEdge(dut.i_clk)
            if irb_unit.bit(dut.o_valid):
                outputs.append(cycle)
                n = len(outputs) - 1
                assert n < len(items), f"{qam_unit.MOD_NAME[mod]} GF({q}): output {n} with {len(items)} symbols in"
                driver.check(items[n], n)
            if cycle in starts:
                dut.i_valid.value = 1
                driver.drive(items[starts.index(cycle)])
            else:
                dut.i_valid.value = 0
                driver.idle()
        assert len(outputs) == len(items), (
            f"{qam_unit.MOD_NAME[mod]} GF({q}): {len(outputs)} outputs for {len(items)} symbols")
        latencies = sorted({o - s for o, s in zip(outputs, starts)})
        spacing = sorted({b - a for a, b in zip(outputs[1:], outputs[2:])})
        figures.append(f"{qam_unit.MOD_NAME[mod]} GF({q}): latency {latencies}, spacing {spacing}")
        assert latencies == [irb_unit.chan_lat(q)], (
            f"{qam_unit.MOD_NAME[mod]} GF({q}): latencies {latencies}, CHAN_LAT is {irb_unit.chan_lat(q)}")
        assert spacing == [T_ROW[q]], f"{qam_unit.MOD_NAME[mod]} GF({q}): output spacing {spacing}, T_row {T_ROW[q]}"
    dut._log.info("irb_chan measured: %s", "; ".join(figures))


@cocotb.test()
async def qam_flush_in_flight(dut):
    """A flush at every cycle of a row's flight, with the modulation and field changing across it."""
    rng = random.Random(67)
    driver = QamDriver(dut, rng)
    fields = irb_unit.sim_fields()
    if 256 in fields:
        pairs = [((256, qam_unit.QAM16), (64, qam_unit.QAM64)), ((64, qam_unit.QAM64), (256, qam_unit.BPSK)),
                 ((64, qam_unit.QAM16), (256, qam_unit.QAM16))]
    else:
        pairs = [((64, qam_unit.QAM16), (64, qam_unit.QAM64)), ((64, qam_unit.QAM64), (64, qam_unit.BPSK)),
                 ((64, qam_unit.BPSK), (64, qam_unit.QAM16))]
    plan, flushes = irb_unit.flush_plan(pairs, lambda kind: irb_unit.chan_lat(kind[0]),
                                        lambda kind: T_ROW[kind[0]])
    items = []
    for _, (q, mod) in plan:
        if mod == qam_unit.BPSK:
            items.append(bpsk_items(rng, q, rng.randint(1, 9))[-1])
        else:
            items.append(qam_unit.qam_symbol(rng, q, mod, rng.choice(qam_unit.QAM_KINDS)))
    driver.prepare(items, lat=True)
    dut.i_field.value = irb_unit.FIELD_CODE[plan[0][1][0]]
    await irb_unit.start(dut)
    dropped = await irb_unit.stream_flush(dut, items, [c for c, _ in plan], flushes, driver.drive, driver.idle,
                                          driver.check)
    dut._log.info("%d symbols, %d flushes, %d symbols dropped", len(items), len(flushes), len(dropped))


# PARAMS extremes: the least dmax of each p gives the largest reciprocals, 145 the smallest
EXTREME_PARAMS = {64: [(8, 8), (9, 16), (5, 1), (7, 4), (8, 145), (1, 1)],
                  256: [(9, 16), (10, 32), (8, 8), (10, 145)]}


def extreme_items(rng, q, mod, p, dmax):
    """Symbols of every count 0 to 15 and shortened ones, at one (p, dmax)."""
    if mod == qam_unit.BPSK:
        items = bpsk_items(rng, q, 36)
        for n, item in enumerate(items):
            if not item["shortened"]:
                item["count"] = n % 16
    else:
        kinds = ["noisy", "zero", "extreme", "weak", "threshold", "noisy"]
        items = [qam_unit.qam_symbol(rng, q, mod, kinds[(count + n) % len(kinds)], count)
                 for count in range(16) for n in range(2)]
        items.append(qam_unit.qam_symbol(rng, q, mod, "shortened"))
    for item in items:
        assert qam_unit.params_ok(q, p, dmax), (q, p, dmax)
        item["p"], item["dmax"] = p, dmax
    return items


@cocotb.test()
async def params_extremes(dut):
    """Every modulation of the build's fields at the PARAMS extremes, with the widest reciprocals."""
    rng = random.Random(1919)
    driver = QamDriver(dut, rng)
    await irb_unit.start(dut)
    widest = 0
    for q in irb_unit.sim_fields():
        items = []
        for mod in qam_unit.mods_of(q):
            for p, dmax in EXTREME_PARAMS[q]:
                items += extreme_items(rng, q, mod, p, dmax)
        rng.shuffle(items)
        driver.prepare(items)
        widest = max([widest] + [chan_par(item["p"], item["dmax"], item["count"])[1] for item in items])
        dut.i_field.value = irb_unit.FIELD_CODE[q]
        cycles = irb_unit.schedule(rng, len(items), T_ROW[q])
        await irb_unit.stream(dut, items, cycles, irb_unit.chan_lat(q), driver.drive, driver.idle, driver.check)
    kinds = {(q, mod) for q, mod in driver.seen}
    assert len(kinds) == sum(len(qam_unit.mods_of(q)) for q in irb_unit.sim_fields()), kinds
    assert widest == max(chan_par(p, dmax, 1)[1] for q in irb_unit.sim_fields() for p, dmax in EXTREME_PARAMS[q])
    dut._log.info("%d symbols, widest reciprocal %d", len(driver.seen), widest)


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_chan(build):
    irb_unit.run("irb_chan", build, "test_chan")
