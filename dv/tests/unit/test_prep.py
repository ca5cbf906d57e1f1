# irb_prep: prepare events to generator starts with their slot's channel constants, and the flush
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge

import irb_unit
import qam_unit
from irb_unit import COUNT_W, DIST_W, MBITS_MAX, RECIP_W, SUM_W, T_ROW

SMP_LAT = 3
START_LAT = SMP_LAT + 2
CHAN_PARS = 1 << COUNT_W
SLOTS = 4
SAMPLES_W = MBITS_MAX * SUM_W + COUNT_W + 1
PAR_W = DIST_W + RECIP_W


def random_samples(rng):
    sums = [rng.randrange(-512, 512) for _ in range(MBITS_MAX)]
    return irb_unit.pack_samples(sums, rng.randrange(CHAN_PARS), rng.random() < 0.1)


def count_of(samples):
    return (samples >> 1) & (CHAN_PARS - 1)


def pack(words, width):
    return sum(word << (k * width) for k, word in enumerate(words))


def unpack(value, count, width):
    return [(value >> (k * width)) & ((1 << width) - 1) for k in range(count)]


def plan(lay, pairs):
    """Launches, events and flushes: events on every pipeline, a flush at every cycle of their flight,
    then a launch of the other field and context and events on every pipeline from three cycles on."""
    launches, events, flushes = [], [], []
    cycle = 2
    for first, after in pairs:
        for k in range(lay.pipes - 1 + START_LAT + 1):
            launches.append((cycle, first))
            base = cycle + 2
            flush = base + k
            events += [(base + p, p, first[1]) for p in range(lay.pipes) if base + p <= flush]
            flushes.append(flush)
            launches.append((flush + 3, after))
            base = flush + 4
            events += [(base + p, p, after[1]) for p in range(lay.pipes)]
            events += [(base + T_ROW[after[0]] + p, p, after[1]) for p in range(lay.pipes)]
            cycle = base + T_ROW[after[0]] + lay.pipes + START_LAT + T_ROW[64]
    return launches, events, flushes


async def run_flush(dut, pairs, seed):
    lay = irb_unit.current_layout()
    assert len(dut.o_pipe_valid) == lay.pipes
    rng = random.Random(seed)
    launches, events, flushes = plan(lay, pairs)
    tables = [[irb_unit.pack_chan_par(rng.getrandbits(DIST_W), rng.getrandbits(RECIP_W)) for _ in range(CHAN_PARS)]
              for _ in range(SLOTS)]
    slot_of = {n: rng.randrange(SLOTS) for n in range(len(launches))}
    launch_at = {cycle: n for n, (cycle, _) in enumerate(launches)}
    event_at = {cycle: n for n, (cycle, _, _) in enumerate(events)}

    # Each context uses the table of its latest launch
    table_of = {}
    current = {}
    for n, (cycle, _, ctx) in enumerate(events):
        for m, (launch_cycle, (_, launch_ctx)) in enumerate(launches):
            if launch_cycle <= cycle and launch_ctx == ctx:
                current[ctx] = m
        table_of[n] = tables[slot_of[current[ctx]]]

    dropped = {n for n, (cycle, _, _) in enumerate(events) if any(cycle <= f < cycle + START_LAT for f in flushes)}
    assert dropped and len(dropped) < len(events)
    due = {}
    for n, (cycle, pipe, _) in enumerate(events):
        if n not in dropped:
            due.setdefault(cycle + START_LAT, {})[pipe] = n
    rows = {n: rng.getrandbits(lay.row_rec_w) for n in range(len(events))}
    samples = {n: [random_samples(rng) for _ in range(lay.dc_max)] for n in range(len(events))}

    dut.i_start_valid.value = 0
    dut.i_start_mod.value = qam_unit.BPSK
    dut.i_slot_chan.value = pack([pack(table, PAR_W) for table in tables], CHAN_PARS * PAR_W)
    dut.i_prep_valid.value = 0
    dut.i_smp_rd_valid.value = 0
    await irb_unit.start(dut)
    reads = {}
    started = 0
    end = max(max(due), max(flushes)) + 8
    for cycle in range(end):
        await FallingEdge(dut.i_clk)

        # Generator starts
        valid = dut.o_pipe_valid.value.to_unsigned()
        expected = due.get(cycle, {})
        assert valid == sum(1 << p for p in expected), (
            f"cycle {cycle}: starts {valid:0{lay.pipes}b}, expected on pipelines {sorted(expected)}")
        # Only the lanes of starting pipelines are read, because the others can hold X in a netlist
        for pipe, n in expected.items():
            seen_samples = unpack(int(irb_unit.lane_value(dut.o_samples, pipe, lay.dc_max * SAMPLES_W), 2),
                                  lay.dc_max, SAMPLES_W)
            seen_par = unpack(int(irb_unit.lane_value(dut.o_par, pipe, lay.dc_max * PAR_W), 2), lay.dc_max, PAR_W)
            assert seen_samples == samples[n], f"event {n} {events[n]}: samples differ"
            assert seen_par == [table_of[n][count_of(s)] for s in samples[n]], \
                f"event {n} {events[n]}: channel constants differ"
            started += 1

        # Sample reads, answered SMP_LAT cycles later whether or not a flush came between
        if irb_unit.bit(dut.o_smp_rd_valid):
            n = event_at[cycle - 1]
            assert dut.o_smp_rd_ctx.value.to_unsigned() == events[n][2]
            assert dut.o_smp_rd_row.value.to_unsigned() == rows[n]
            reads[cycle + SMP_LAT] = n
        if cycle in reads:
            dut.i_smp_rd_valid.value = 1
            dut.i_smp_rd_samples.value = pack(samples[reads[cycle]], SAMPLES_W)
        else:
            dut.i_smp_rd_valid.value = 0
            dut.i_smp_rd_samples.value = rng.getrandbits(lay.dc_max * SAMPLES_W)

        # Inputs of this cycle
        dut.i_flush.value = int(cycle in flushes)
        if cycle in launch_at:
            n = launch_at[cycle]
            field, ctx = launches[n][1]
            dut.i_start_valid.value = 1
            dut.i_start_ctx.value = ctx
            dut.i_start_field.value = irb_unit.FIELD_CODE[field]
            dut.i_start_slot.value = slot_of[n]
        else:
            dut.i_start_valid.value = 0
        if cycle in event_at:
            n = event_at[cycle]
            dut.i_prep_valid.value = 1
            dut.i_prep_pipe.value = events[n][1]
            dut.i_prep_ctx.value = events[n][2]
            dut.i_prep_row.value = rows[n]
        else:
            dut.i_prep_valid.value = 0
            dut.i_prep_pipe.value = rng.randrange(lay.pipes)
            dut.i_prep_row.value = rng.getrandbits(lay.row_rec_w)
    assert started == len(events) - len(dropped)
    dut._log.info("%d events, %d flushes, %d events dropped", len(events), len(flushes), len(dropped))


@cocotb.test()
async def flush_in_flight(dut):
    # (field, context) before and after each flush
    if 256 in irb_unit.sim_fields():
        pairs = [((256, 0), (64, 1)), ((64, 1), (256, 0)), ((64, 0), (64, 0))]
    else:
        pairs = [((64, 0), (64, 1)), ((64, 1), (64, 0))]
    await run_flush(dut, pairs, 7)


# Symbol-level demapping: the modulation and the constants of each modulation and count

QAM_MODS = 2


def mod_plan(lay, rng, phases):
    """Launches of both contexts with every modulation, then rounds of events on every pipeline.

    A context is launched only while none of its events is in flight, and rounds are T_row of GF(256) apart.
    """
    fields = lay.fields
    combos = [(q, mod) for q in fields for mod in qam_unit.mods_of(q)]
    launches, events = [], []
    cycle = 2
    for phase in range(phases):
        for ctx in (0, 1):
            q, mod = combos[(phase + 2 * ctx) % len(combos)] if phase < len(combos) else rng.choice(combos)
            launches.append((cycle, ctx, q, rng.randrange(SLOTS), mod))
            cycle += 1
        base = cycle + 2
        for round_index in range(3):
            for pipe in range(lay.pipes):
                events.append((base + pipe, pipe, rng.randrange(2)))
            base += T_ROW[256]
        cycle = base + START_LAT + 2
    return launches, events


@cocotb.test()
async def qam_mod_and_constants(dut):
    lay = irb_unit.current_layout()
    rng = random.Random(17)
    mod_w = len(dut.o_mod) // lay.pipes
    assert len(dut.o_mod) == lay.pipes * mod_w
    irb_unit.check_width(dut.i_slot_chan_qam, SLOTS * QAM_MODS * CHAN_PARS * PAR_W)
    launches, events = mod_plan(lay, rng, 12)

    # Distinct constants for every slot, modulation and count
    words = rng.sample(range(1 << PAR_W), SLOTS * 3 * CHAN_PARS)
    tables = {(slot, mod): words[(slot * 3 + mod) * CHAN_PARS:(slot * 3 + mod + 1) * CHAN_PARS]
              for slot in range(SLOTS) for mod in (qam_unit.BPSK, qam_unit.QAM16, qam_unit.QAM64)}
    bpsk_words = [tables[(slot, qam_unit.BPSK)] for slot in range(SLOTS)]
    qam_words = [word for slot in range(SLOTS) for mod in (qam_unit.QAM16, qam_unit.QAM64)
                 for word in tables[(slot, mod)]]

    launch_at = {launch[0]: launch for launch in launches}
    event_at = {cycle: n for n, (cycle, _, _) in enumerate(events)}
    job_of = {}
    current = {}
    for n, (cycle, _, ctx) in enumerate(events):
        for launch in launches:
            if launch[0] <= cycle and launch[1] == ctx:
                current[ctx] = launch
        job_of[n] = current[ctx]
    due = {}
    for n, (cycle, pipe, _) in enumerate(events):
        due.setdefault(cycle + START_LAT, {})[pipe] = n
    rows = {n: rng.getrandbits(lay.row_rec_w) for n in range(len(events))}
    samples = {n: [random_samples(rng) for _ in range(lay.dc_max)] for n in range(len(events))}

    dut.i_flush.value = 0
    dut.i_start_valid.value = 0
    dut.i_slot_chan.value = pack([pack(table, PAR_W) for table in bpsk_words], CHAN_PARS * PAR_W)
    dut.i_slot_chan_qam.value = pack(qam_words, PAR_W)
    dut.i_prep_valid.value = 0
    dut.i_smp_rd_valid.value = 0
    await irb_unit.start(dut)
    reads = {}
    seen = set()
    for cycle in range(max(due) + 8):
        await FallingEdge(dut.i_clk)

        valid = dut.o_pipe_valid.value.to_unsigned()
        expected = due.get(cycle, {})
        assert valid == sum(1 << p for p in expected), (
            f"cycle {cycle}: starts {valid:0{lay.pipes}b}, expected on pipelines {sorted(expected)}")
        for pipe, n in expected.items():
            _, ctx, q, slot, mod = job_of[n]
            what = f"event {n} {events[n]} of context {ctx}, GF({q}) {qam_unit.MOD_NAME[mod]} slot {slot}"
            seen_mod = int(irb_unit.lane_value(dut.o_mod, pipe, mod_w), 2)
            assert seen_mod == mod, f"{what}: o_mod {seen_mod}, expected {mod}"
            seen_samples = unpack(int(irb_unit.lane_value(dut.o_samples, pipe, lay.dc_max * SAMPLES_W), 2),
                                  lay.dc_max, SAMPLES_W)
            assert seen_samples == samples[n], f"{what}: samples differ"
            seen_par = unpack(int(irb_unit.lane_value(dut.o_par, pipe, lay.dc_max * PAR_W), 2), lay.dc_max, PAR_W)
            want_par = [tables[(slot, mod)][count_of(s)] for s in samples[n]]
            for lane, (got, want) in enumerate(zip(seen_par, want_par)):
                assert got == want, (
                    f"{what}: lane {lane} count {count_of(samples[n][lane])} constants {got:#x}, expected {want:#x}"
                    f" (BPSK table {tables[(slot, 0)][count_of(samples[n][lane])]:#x})")
            seen |= {(mod, count_of(s)) for s in samples[n]}

        if irb_unit.bit(dut.o_smp_rd_valid):
            n = event_at[cycle - 1]
            assert dut.o_smp_rd_ctx.value.to_unsigned() == events[n][2]
            assert dut.o_smp_rd_row.value.to_unsigned() == rows[n]
            reads[cycle + SMP_LAT] = n
        if cycle in reads:
            dut.i_smp_rd_valid.value = 1
            dut.i_smp_rd_samples.value = pack(samples[reads[cycle]], SAMPLES_W)
        else:
            dut.i_smp_rd_valid.value = 0
            dut.i_smp_rd_samples.value = rng.getrandbits(lay.dc_max * SAMPLES_W)

        if cycle in launch_at:
            _, ctx, q, slot, mod = launch_at[cycle]
            dut.i_start_valid.value = 1
            dut.i_start_ctx.value = ctx
            dut.i_start_field.value = irb_unit.FIELD_CODE[q]
            dut.i_start_slot.value = slot
            dut.i_start_mod.value = mod
        else:
            dut.i_start_valid.value = 0
            dut.i_start_mod.value = rng.randrange(3)
        if cycle in event_at:
            n = event_at[cycle]
            dut.i_prep_valid.value = 1
            dut.i_prep_pipe.value = events[n][1]
            dut.i_prep_ctx.value = events[n][2]
            dut.i_prep_row.value = rows[n]
        else:
            dut.i_prep_valid.value = 0
            dut.i_prep_pipe.value = rng.randrange(lay.pipes)
            dut.i_prep_row.value = rng.getrandbits(lay.row_rec_w)
    missing = {(mod, k) for mod in (0, 1, 2) for k in range(CHAN_PARS)} - seen
    assert not missing, f"(modulation, count) pairs never started: {sorted(missing)}"
    dut._log.info("%d launches, %d events", len(launches), len(events))


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_prep(build):
    irb_unit.run("irb_prep", build, "test_prep")
