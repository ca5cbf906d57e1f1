# irb_prep: prepare events to generator starts with their context's channel constants, and the flush
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge

import irb_unit
import qam_unit
from irb_unit import COUNT_W, DIST_W, MBITS_MAX, RECIP_W, SUM_W, T_ROW
from irbmodel.chan import chan_par

SMP_LAT = 3
START_LAT = SMP_LAT + 2
CHAN_PARS = 1 << COUNT_W
SLOTS = 4
SAMPLES_W = MBITS_MAX * SUM_W + COUNT_W + 1
PAR_W = DIST_W + RECIP_W

# A write for a context may not land in the three cycles after one of its events
WRITE_QUIET = 3


def random_samples(rng, count=None):
    sums = [rng.randrange(-512, 512) for _ in range(MBITS_MAX)]
    count = rng.randrange(CHAN_PARS) if count is None else count
    return irb_unit.pack_samples(sums, count, rng.random() < 0.1)


def count_of(samples):
    return (samples >> 1) & (CHAN_PARS - 1)


def pack(words, width):
    return sum(word << (k * width) for k, word in enumerate(words))


def unpack(value, count, width):
    return [(value >> (k * width)) & ((1 << width) - 1) for k in range(count)]


def write_cycle(rng, launch, ctx, events, taken, latest=None, turn=0):
    """A cycle from the launch on for the launch's write of its context's set.

    It is at most the context's first event after the launch (or `latest`), no event of the context lies
    in the WRITE_QUIET cycles before it, and no other write is in it, since there is one write port.
    """
    first = min((cycle for cycle, _, c in events if c == ctx and cycle >= launch), default=launch + 4)
    if latest is not None:
        first = min(first, latest)
    choices = [w for w in range(launch, first + 1)
               if w not in taken and not any(c == ctx and w - WRITE_QUIET <= cycle < w for cycle, _, c in events)]
    assert choices, f"no cycle for the write of context {ctx} launched in {launch}"
    # In turn the cycle after the launch, as irb_core writes it, the launch's own cycle and any allowed one
    prefer = (launch + 1, launch, None)[turn % 3]
    cycle = prefer if prefer in choices else rng.choice(choices)
    taken.add(cycle)
    return cycle


def sets_in_use(events, writes):
    """The set each event uses: the last one written for its context in a cycle up to its own."""
    used = {}
    for n, (cycle, _, ctx) in enumerate(events):
        last = [w for w in writes if w[1] == ctx and w[0] <= cycle]
        assert last, f"event {n} {events[n]} has no set written"
        used[n] = max(last, key=lambda w: w[0])[2]
    return used


class Driver:
    """Drives launches, set writes, events and sample reads, and checks every generator start."""

    def __init__(self, dut, rng, lay):
        self.dut, self.rng, self.lay = dut, rng, lay
        self.reads = {}
        self.started = 0

    def idle_inputs(self):
        dut = self.dut
        dut.i_flush.value = 0
        dut.i_start_valid.value = 0
        dut.i_start_mod.value = qam_unit.BPSK
        dut.i_chan_valid.value = 0
        dut.i_chan_ctx.value = 0
        dut.i_chan.value = 0
        dut.i_prep_valid.value = 0
        dut.i_smp_rd_valid.value = 0

    def check_starts(self, cycle, expected, check):
        dut, lay = self.dut, self.lay
        valid = dut.o_pipe_valid.value.to_unsigned()
        assert valid == sum(1 << p for p in expected), (
            f"cycle {cycle}: starts {valid:0{lay.pipes}b}, expected on pipelines {sorted(expected)}")
        # Only the lanes of starting pipelines are read, because the others can hold X in a netlist
        for pipe, n in expected.items():
            seen_samples = unpack(int(irb_unit.lane_value(dut.o_samples, pipe, lay.dc_max * SAMPLES_W), 2),
                                  lay.dc_max, SAMPLES_W)
            seen_par = unpack(int(irb_unit.lane_value(dut.o_par, pipe, lay.dc_max * PAR_W), 2), lay.dc_max, PAR_W)
            check(pipe, n, seen_samples, seen_par)
            self.started += 1

    def sample_reads(self, cycle, events, event_at, rows, samples):
        """Answers each read SMP_LAT cycles later, whether or not a flush came between."""
        dut, rng, lay = self.dut, self.rng, self.lay
        if irb_unit.bit(dut.o_smp_rd_valid):
            n = event_at[cycle - 1]
            assert dut.o_smp_rd_ctx.value.to_unsigned() == events[n][2]
            assert dut.o_smp_rd_row.value.to_unsigned() == rows[n]
            self.reads[cycle + SMP_LAT] = n
        if cycle in self.reads:
            dut.i_smp_rd_valid.value = 1
            dut.i_smp_rd_samples.value = pack(samples[self.reads[cycle]], SAMPLES_W)
        else:
            dut.i_smp_rd_valid.value = 0
            dut.i_smp_rd_samples.value = rng.getrandbits(lay.dc_max * SAMPLES_W)

    def set_write(self, cycle, write_at):
        dut = self.dut
        if cycle in write_at:
            ctx, words = write_at[cycle][1:3]
            dut.i_chan_valid.value = 1
            dut.i_chan_ctx.value = ctx
            dut.i_chan.value = pack(words, PAR_W)
        else:
            dut.i_chan_valid.value = 0
            dut.i_chan_ctx.value = self.rng.randrange(2)
            dut.i_chan.value = self.rng.getrandbits(CHAN_PARS * PAR_W)

    def event(self, cycle, events, event_at, rows):
        dut, rng, lay = self.dut, self.rng, self.lay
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


def plan(lay, pairs):
    """Launches, events and flushes: events on every pipeline, a flush at every cycle of their flight,
    then a launch of the other field and context and events on every pipeline from three cycles on.
    Where the contexts differ, the flushed context then has events again without a launch, on the set
    that the flush left in place."""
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
            base += 2 * T_ROW[after[0]]
            if first[1] != after[1]:
                events += [(base + p, p, first[1]) for p in range(lay.pipes)]
                base += T_ROW[first[0]]
            cycle = base + lay.pipes + START_LAT + T_ROW[64]
    return launches, events, flushes


def random_tables(rng):
    """(p, dmax of BPSK, 16-QAM and 64-QAM) of a table per slot that the loader accepts, every dmax distinct."""
    dmaxes = rng.sample(range(32, 146), 3 * SLOTS)
    return [(rng.randint(1, 8), tuple(dmaxes[3 * slot:3 * slot + 3])) for slot in range(SLOTS)]


def chan_set(table, mod):
    """The set irb_core writes for a job of this table and modulation: the model's constants by count."""
    p, dmaxes = table
    return [irb_unit.pack_chan_par(*chan_par(p, dmaxes[mod], k)) for k in range(CHAN_PARS)]


async def run_flush(dut, pairs, seed):
    lay = irb_unit.current_layout()
    assert len(dut.o_pipe_valid) == lay.pipes
    irb_unit.check_width(dut.i_chan, CHAN_PARS * PAR_W)
    rng = random.Random(seed)
    launches, events, flushes = plan(lay, pairs)

    # Distinct random words for every count, count 0 included, so that a wrong entry or set shows
    tables = [[irb_unit.pack_chan_par(rng.getrandbits(DIST_W), rng.getrandbits(RECIP_W)) for _ in range(CHAN_PARS)]
              for _ in range(SLOTS)]
    taken = set()
    writes = []
    for n, (cycle, (_, ctx)) in enumerate(launches):
        later = [c for c, _ in launches[n + 1:]]
        writes.append((write_cycle(rng, cycle, ctx, events, taken, min(later, default=None), n), ctx,
                       tables[rng.randrange(SLOTS)]))
    launch_at = {cycle: n for n, (cycle, _) in enumerate(launches)}
    write_at = {w[0]: w for w in writes}
    event_at = {cycle: n for n, (cycle, _, _) in enumerate(events)}
    table_of = sets_in_use(events, writes)

    dropped = {n for n, (cycle, _, _) in enumerate(events) if any(cycle <= f < cycle + START_LAT for f in flushes)}
    assert dropped and len(dropped) < len(events)

    # Events whose context was not launched again since a flush
    kept_set = []
    for n, (cycle, _, ctx) in enumerate(events):
        launched = max(c for c, (_, c_ctx) in launches if c_ctx == ctx and c <= cycle)
        if n not in dropped and any(launched < f < cycle for f in flushes):
            kept_set.append(n)
    assert kept_set or all(first[1] == after[1] for first, after in pairs)
    due = {}
    for n, (cycle, pipe, _) in enumerate(events):
        if n not in dropped:
            due.setdefault(cycle + START_LAT, {})[pipe] = n
    rows = {n: rng.getrandbits(lay.row_rec_w) for n in range(len(events))}
    samples = {n: [random_samples(rng) for _ in range(lay.dc_max)] for n in range(len(events))}

    def check(pipe, n, seen_samples, seen_par):
        assert seen_samples == samples[n], f"event {n} {events[n]}: samples differ"
        assert seen_par == [table_of[n][count_of(s)] for s in samples[n]], \
            f"event {n} {events[n]}: channel constants differ"

    driver = Driver(dut, rng, lay)
    driver.idle_inputs()
    await irb_unit.start(dut)
    end = max(max(due), max(flushes)) + 8
    for cycle in range(end):
        await FallingEdge(dut.i_clk)
        driver.check_starts(cycle, due.get(cycle, {}), check)
        driver.sample_reads(cycle, events, event_at, rows, samples)

        # Inputs of this cycle
        dut.i_flush.value = int(cycle in flushes)
        if cycle in launch_at:
            field, ctx = launches[launch_at[cycle]][1]
            dut.i_start_valid.value = 1
            dut.i_start_ctx.value = ctx
            dut.i_start_field.value = irb_unit.FIELD_CODE[field]
        else:
            dut.i_start_valid.value = 0
        driver.set_write(cycle, write_at)
        driver.event(cycle, events, event_at, rows)
    assert driver.started == len(events) - len(dropped)
    dut._log.info("%d events, %d flushes, %d events dropped, %d kept across a flush on their old set",
                  len(events), len(flushes), len(dropped), len(kept_set))


@cocotb.test()
async def flush_in_flight(dut):
    # (field, context) before and after each flush
    if 256 in irb_unit.sim_fields():
        pairs = [((256, 0), (64, 1)), ((64, 1), (256, 0)), ((64, 0), (64, 0))]
    else:
        pairs = [((64, 0), (64, 1)), ((64, 1), (64, 0))]
    await run_flush(dut, pairs, 7)


# Symbol-level demapping: the modulation and the constants of each modulation and count

def mod_plan(lay, rng, phases):
    """Launches of both contexts with every modulation, then rounds of events on every pipeline.

    A context is launched only while none of its events is in flight, and rounds are T_row of GF(256) apart.
    """
    fields = lay.fields
    combos = [(q, mod) for q in fields for mod in qam_unit.mods_of(q)]
    launches, events, rewrites = [], [], []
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
            # A set written again without a launch, between two rounds
            if round_index == 1:
                rewrites.append((base + lay.pipes + WRITE_QUIET + rng.randrange(4), rng.randrange(2),
                                 rng.randrange(SLOTS)))
            base += T_ROW[256]
        cycle = base + START_LAT + 2
    return launches, events, rewrites


@cocotb.test()
async def qam_mod_and_constants(dut):
    lay = irb_unit.current_layout()
    rng = random.Random(17)
    mod_w = len(dut.o_mod) // lay.pipes
    assert len(dut.o_mod) == lay.pipes * mod_w
    irb_unit.check_width(dut.i_chan, CHAN_PARS * PAR_W)
    launches, events, rewrites = mod_plan(lay, rng, 16)

    # Every slot's table has its own dmax for each modulation, so every set differs from the others at counts 1 to 15
    tables = random_tables(rng)
    sets = {(slot, mod): chan_set(tables[slot], mod)
            for slot in range(SLOTS) for mod in (qam_unit.BPSK, qam_unit.QAM16, qam_unit.QAM64)}

    taken = set()
    writes = []
    for n, launch in enumerate(launches):
        cycle, ctx, _, slot, mod = launch
        writes.append((write_cycle(rng, cycle, ctx, events, taken, turn=n // 2), ctx, sets[(slot, mod)], launch))
    for cycle, ctx, slot in rewrites:
        assert cycle not in taken
        assert not any(c == ctx and cycle - WRITE_QUIET <= e < cycle for e, _, c in events), "rewrite in quiet cycles"
        mod = max((w for w in writes if w[1] == ctx and w[0] <= cycle and w[3] is not None), key=lambda w: w[0])[3][4]
        taken.add(cycle)
        writes.append((cycle, ctx, sets[(slot, mod)], None))
    writes.sort(key=lambda w: w[0])
    launch_at = {launch[0]: launch for launch in launches}
    write_at = {w[0]: w for w in writes}
    event_at = {cycle: n for n, (cycle, _, _) in enumerate(events)}
    set_of = sets_in_use(events, writes)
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

    # The lanes of each modulation's events take the counts in turn, so that every count meets every modulation
    samples = {}
    turns = {}
    for n in range(len(events)):
        mod = job_of[n][4]
        first = turns.get(mod, 0)
        samples[n] = [random_samples(rng, (first + lane) % CHAN_PARS) for lane in range(lay.dc_max)]
        turns[mod] = first + lay.dc_max
    seen = set()

    def check(pipe, n, seen_samples, seen_par):
        _, ctx, q, slot, mod = job_of[n]
        what = f"event {n} {events[n]} of context {ctx}, GF({q}) {qam_unit.MOD_NAME[mod]} slot {slot}"
        seen_mod = int(irb_unit.lane_value(dut.o_mod, pipe, mod_w), 2)
        assert seen_mod == mod, f"{what}: o_mod {seen_mod}, expected {mod}"
        assert seen_samples == samples[n], f"{what}: samples differ"
        want_par = [set_of[n][count_of(s)] for s in samples[n]]
        for lane, (got, want) in enumerate(zip(seen_par, want_par)):
            assert got == want, (
                f"{what}: lane {lane} count {count_of(samples[n][lane])} constants {got:#x}, expected {want:#x}"
                f" (BPSK set {sets[(slot, 0)][count_of(samples[n][lane])]:#x})")
        seen.update((mod, count_of(s)) for s in samples[n])

    driver = Driver(dut, rng, lay)
    driver.idle_inputs()
    await irb_unit.start(dut)
    for cycle in range(max(due) + 8):
        await FallingEdge(dut.i_clk)
        driver.check_starts(cycle, due.get(cycle, {}), check)
        driver.sample_reads(cycle, events, event_at, rows, samples)

        if cycle in launch_at:
            _, ctx, q, slot, mod = launch_at[cycle]
            dut.i_start_valid.value = 1
            dut.i_start_ctx.value = ctx
            dut.i_start_field.value = irb_unit.FIELD_CODE[q]
            dut.i_start_mod.value = mod
        else:
            dut.i_start_valid.value = 0
            dut.i_start_mod.value = rng.randrange(3)
        driver.set_write(cycle, write_at)
        driver.event(cycle, events, event_at, rows)
    missing = {(mod, k) for mod in (0, 1, 2) for k in range(CHAN_PARS)} - seen
    assert not missing, f"(modulation, count) pairs never started: {sorted(missing)}"
    same_cycle = sum(1 for w in writes if w[3] is not None and w[0] == w[3][0])
    assert same_cycle and len(rewrites), "no write in its launch's cycle, or no write without a launch"
    dut._log.info("%d launches, %d events, %d writes in the launch's cycle, %d without a launch",
                  len(launches), len(events), same_cycle, len(rewrites))


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_prep(build):
    irb_unit.run("irb_prep", build, "test_prep")
