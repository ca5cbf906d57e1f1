# irb_harq on 16- and 64-QAM jobs: directed checks computed from the specification's formulas
import cocotb
import pytest

import irb_unit
from irbmodel.codes import load_table
from irbmodel.ratematch import circular_buffer, transmitted_columns
from test_harq import CODES, TABLES, ERR_FIELD, HarqJob, harq_bench, signed_bytes

MOD_BPSK, MOD_QAM16, MOD_QAM64, MOD_RESERVED = 0, 1, 2, 3
BITS = {MOD_QAM16: 2, MOD_QAM64: 3}
AMP = {MOD_QAM16: 24, MOD_QAM64: 12}
QSUM_W = 12
QSUM_MIN, QSUM_MAX = -(1 << (QSUM_W - 1)), (1 << (QSUM_W - 1)) - 1
COUNT_MAX = 15
JOB_TIMEOUT = 30000


def dims(q, mod):
    return irb_unit.MBITS[q] // BITS[mod]


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


class QamJob(HarqJob):
    def __init__(self, *args, mod, proc=0, **kwargs):
        super().__init__(*args, **kwargs)
        self.mod, self.proc = mod, proc
        self.d = dims(self.table.q, mod) if mod in BITS else irb_unit.MBITS[self.table.q]
        self.m = self.d
        if kwargs.get("src_len") is None:
            self.src_len = self.e * self.d

    def __repr__(self):
        return f"{super().__repr__()} MOD {self.mod} proc {self.proc}"


def record_bytes(q):
    return 8 if q == 64 else 16


def count_at(q):
    return 60 if q == 64 else 80


def pack_records(q, sums, counts):
    out = bytearray()
    for col_sums, count in zip(sums, counts):
        word = count << count_at(q)
        for d, value in enumerate(col_sums):
            word |= (value & 0xFFF) << (QSUM_W * d)
        out += word.to_bytes(record_bytes(q), "little")
    return bytes(out)


def qam_derate(job, stored=None):
    """Sums, counts and shortened flags by Rate matching and Symbol-level demapping, Sums."""
    t, d = job.table, job.d
    if stored is None:
        sums = [[0] * d for _ in range(t.n)]
        counts = [0] * t.n
    else:
        sums = [list(s) for s in stored[0]]
        counts = list(stored[1])
    for pos, col in enumerate(transmitted_columns(t, job.s, job.pn, job.rv, job.e)):
        if counts[col] == COUNT_MAX:
            continue
        for dim in range(d):
            total = sums[col][dim] + job.samples[pos * d + dim]
            sums[col][dim] = min(max(total, QSUM_MIN), QSUM_MAX)
        counts[col] += 1
    shortened = [t.k - job.s <= col < t.k for col in range(t.n)]
    return sums, counts, shortened


def qam_decision(mod, col_sums, count):
    """Nearest level per dimension (thresholds k A_b (2 j - 2^b), strict), Gray-labelled."""
    b, unit = BITS[mod], AMP[mod]
    value = 0
    for dim, y in enumerate(col_sums):
        level = sum(1 for j in range(1, 1 << b) if y > count * unit * (2 * j - (1 << b)))
        value |= (level ^ (level >> 1)) << (dim * b)
    return value


async def run_qam(hb, job, stored=None, expect=None):
    """Runs one job and checks its result, the core's samples and decisions, and the write-back."""
    bench, t = hb.bench, job.table
    hb.tables[job.slot] = t
    hb.job_now = job
    hb.memory.write(job.src_addr, signed_bytes(job.samples))
    if stored is not None:
        hb.memory.write(job.base, pack_records(t.q, *stored))
    writes = len(hb.wr[job.ctx].requests)
    reads = len(hb.rd[job.ctx].requests)
    go_before = len(hb.core.go)
    count = len(hb.port.results)
    if job.stream:
        hb.stream.load(job)
    hb.port.job = job
    await bench.until(lambda: len(hb.port.results) > count, JOB_TIMEOUT, f"result of {job}")
    result = hb.port.results[-1]
    if hb.stream.stream_job:
        await bench.until(lambda: not hb.stream.beats, 300, f"stream packet of {job} consumed")
        hb.stream.stream_job = False
    seen = (result["error"], result["detail"])
    assert seen == (expect or (0, 0)), f"{job}: error/detail {seen}, expected {expect or (0, 0)}"
    if expect is not None:
        assert len(hb.rd[job.ctx].requests) == reads, f"{job}: read after {expect}"
        assert len(hb.core.go) == go_before, f"{job}: go after {expect}"
        return None

    read_bytes = sum(r.length for r in hb.rd[job.ctx].requests[reads:])
    want_bytes = (t.n * record_bytes(t.q) if job.combine else 0) + (0 if job.stream else job.e * job.d)
    assert read_bytes == want_bytes, f"{job}: {read_bytes} bytes requested, expected {want_bytes}"

    sums, counts, shortened = qam_derate(job, stored if job.combine else None)
    store, decisions = hb.core.samples[job.ctx], hb.core.decisions[job.ctx]
    for col in range(t.n):
        word = store[t.columns[col]]
        flat = word >> (1 + irb_unit.COUNT_W)
        got = ([signed((flat >> (QSUM_W * d)) & 0xFFF, QSUM_W) for d in range(job.d)],
               (word >> 1) & 0xF, word & 1)
        assert got == (sums[col], counts[col], int(shortened[col])), \
            f"{job}: column {col} samples {got}, expected {(sums[col], counts[col], int(shortened[col]))}"
        hd = 0 if shortened[col] or counts[col] == 0 else qam_decision(job.mod, sums[col], counts[col])
        assert decisions.get(col) == hd, f"{job}: column {col} decision {decisions.get(col)}, expected {hd}"

    if job.harq_en:
        new = hb.wr[job.ctx].requests[writes:]
        want = pack_records(t.q, sums, counts)
        assert len(new) == 1 and bytes(new[0].data[:len(want)]) == want, f"{job}: write-back differs"
    return sums, counts


def qam_job(hb, name, mod, ctx=0, stream=False, s=0, pn=0, rv=0, e=None, harq_en=False, combine=False,
            proc=0, base=None, samples=None, level_samples=False):
    table = load_table(CODES / f"{name}.json")
    d = dims(table.q, mod) if mod in BITS else irb_unit.MBITS[table.q]
    ncb = len(circular_buffer(table, s, pn))
    e = ncb if e is None else e
    if samples is None and level_samples and mod in BITS:
        # Exact levels and their midpoints, which are the ties of a single reception
        unit = AMP[mod]
        points = [(2 * level - (1 << BITS[mod]) + 1) * unit for level in range(1 << BITS[mod])]
        points += [p + unit for p in points[:-1]]
        samples = [hb.rng.choice(points) for _ in range(e * d)]
    elif samples is None:
        samples = [hb.rng.randint(-128, 127) for _ in range(e * d)]
    src_addr = hb.place(e * d)
    if base is None:
        base = hb.place(table.n * record_bytes(table.q), align=16)
    return QamJob(name, table, ctx, hb.rng.randrange(4), s, pn, rv, e, samples, stream, src_addr, base,
                  harq_en, combine, mod=mod, proc=proc)


def build_mods(q):
    return (MOD_QAM16, MOD_QAM64) if q == 64 else (MOD_QAM16,)


@cocotb.test()
async def qam_intake(dut):
    # Memory and stream jobs of every supported field and QAM order, single receptions on exact levels and
    # ties, then a retransmission that combines with the write-back
    hb = await harq_bench(dut, 2100)
    for name in TABLES[hb.lay.build]:
        q = load_table(CODES / f"{name}.json").q
        for mod in build_mods(q):
            for ctx, stream in ((0, False), (1, False), (1, True)):
                first = qam_job(hb, name, mod, ctx=ctx, stream=stream, harq_en=True, proc=ctx,
                                level_samples=True)
                stored = await run_qam(hb, first)
                again = qam_job(hb, name, mod, ctx=ctx, stream=stream, rv=2, e=first.e // 2 + 1,
                                harq_en=True, combine=True, proc=ctx, base=first.base)
                await run_qam(hb, again, stored)
    hb.finish()


@cocotb.test()
async def qam_count_limit(dut):
    # A two-symbol buffer sent 40 times stops adding at count 15, and stored sums near the limit saturate
    hb = await harq_bench(dut, 2200)
    name = TABLES[hb.lay.build][0]
    table = load_table(CODES / f"{name}.json")
    for mod in build_mods(table.q):
        job = qam_job(hb, name, mod, ctx=1, s=table.k - 1, pn=table.m - 1, e=40, harq_en=True)
        await run_qam(hb, job)
        d = dims(table.q, mod)
        sums = [[hb.rng.choice([2000, -2000, 1900, -1990]) for _ in range(d)] for _ in range(table.n)]
        counts = [hb.rng.choice([1, 5, 14, 15]) for _ in range(table.n)]
        job = qam_job(hb, name, mod, ctx=0, e=table.n, harq_en=True, combine=True,
                      samples=[hb.rng.choice([127, -128, 100]) for _ in range(table.n * d)])
        await run_qam(hb, job, (sums, counts))
    hb.finish()


@cocotb.test()
async def qam_field_errors(dut):
    # FIELD 8 for MOD 3 (and 64-QAM on GF(256)), FIELD 9 for a combine against another known modulation,
    # and the state made unknown by a HARQ_BASE write
    hb = await harq_bench(dut, 2300)
    name = TABLES[hb.lay.build][0]
    job = qam_job(hb, name, MOD_QAM16, ctx=0, harq_en=True)
    job.mod = MOD_RESERVED
    await run_qam(hb, job, expect=(ERR_FIELD, 8))
    for gf256 in TABLES[hb.lay.build]:
        if load_table(CODES / f"{gf256}.json").q == 256:
            job = qam_job(hb, gf256, MOD_QAM16, ctx=1)
            job.mod = MOD_QAM64
            await run_qam(hb, job, expect=(ERR_FIELD, 8))

    # Process 5 written back as 16-QAM
    first = qam_job(hb, name, MOD_QAM16, ctx=0, harq_en=True, proc=5)
    stored = await run_qam(hb, first)
    wrong = qam_job(hb, name, MOD_QAM64, ctx=1, harq_en=True, combine=True, proc=5, base=first.base)
    await run_qam(hb, wrong, expect=(ERR_FIELD, 9))
    # Process 6 has no known state since reset, so a 64-QAM job combines with it, and process 5 takes 16-QAM
    d = dims(first.table.q, MOD_QAM64)
    zero = ([[0] * d for _ in range(first.table.n)], [0] * first.table.n)
    other = qam_job(hb, name, MOD_QAM64, ctx=1, harq_en=True, combine=True, proc=6)
    await run_qam(hb, other, zero)
    right = qam_job(hb, name, MOD_QAM16, ctx=1, harq_en=True, combine=True, proc=5, base=first.base, rv=1)
    await run_qam(hb, right, stored)

    # A HARQ_BASE write of process 5 makes its state unknown, so a 64-QAM job combines
    hb.port.base_wr = 1 << 5
    await hb.bench.until(lambda: hb.port.base_wr == 0, 10, "HARQ_BASE write")
    after = qam_job(hb, name, MOD_QAM64, ctx=1, harq_en=True, combine=True, proc=5, rv=3)
    await run_qam(hb, after, zero)

    # A failed write-back of process 7 leaves its state unknown, although the write-back before it was 16-QAM
    await run_qam(hb, qam_job(hb, name, MOD_QAM16, ctx=0, harq_en=True, proc=7))
    failing = qam_job(hb, name, MOD_QAM16, ctx=0, harq_en=True, proc=7)
    failing.write_fault = True
    hb.tables[failing.slot] = failing.table
    hb.job_now = failing
    hb.memory.write(failing.src_addr, signed_bytes(failing.samples))
    count = len(hb.port.results)
    hb.port.job = failing
    await hb.bench.until(lambda: len(hb.port.results) > count, JOB_TIMEOUT, f"result of {failing}")
    seen = (hb.port.results[-1]["error"], hb.port.results[-1]["detail"])
    assert seen == (0x02, 2), f"{failing}: error/detail {seen}, expected (2, 2)"
    hb.job_now = None
    await run_qam(hb, qam_job(hb, name, MOD_QAM64, ctx=1, harq_en=True, combine=True, proc=7), zero)
    hb.finish()


@cocotb.test()
async def qam_intake_latency(dut):
    # With every beat offered back to back and the core always ready, the go of an urgent QAM job comes within
    # 18 cycles of its last memory or stream beat, as for BPSK (test_harq.full_rate_intake), because the
    # engine paces its memory reads and holds the stream while its buffer is full.
    hb = await harq_bench(dut, 2400)
    hb.core.smp_ready_p, hb.core.init_ready_all = 1.0, True
    hb.stream.offer_p, hb.stream.hold_p = 1.0, 0.0
    for port in hb.rd:
        port.rsp_valid_p, port.latency = 1.0, (8, 8)
    for name in TABLES[hb.lay.build]:
        q = load_table(CODES / f"{name}.json").q
        for mod in build_mods(q):
            for stream in (False, True):
                job = qam_job(hb, name, mod, ctx=1, stream=stream, rv=1)
                source = hb.stream.beat_cycles if stream else hb.rd[1].beat_cycles
                beats_before, go_before = len(source), len(hb.core.go)
                await run_qam(hb, job)
                cycles = source[beats_before:]
                go = hb.core.go[go_before][0]
                kind = "stream" if stream else "memory"
                dut._log.info("%s: %d %s beats over %d cycles, go %d cycles after the last beat", job,
                              len(cycles), kind, cycles[-1] - cycles[0] + 1, go - cycles[-1])
                assert go - cycles[-1] <= 18, f"{job}: go {go - cycles[-1]} cycles after the last {kind} beat"
    hb.finish()


async def run_qam_fault(hb, job, expect):
    """Runs a QAM memory job that fails its sample read or passes its deadline in mid-read."""
    bench, t, ctx = hb.bench, job.table, job.ctx
    hb.tables[job.slot] = t
    hb.job_now = job
    hb.memory.write(job.src_addr, signed_bytes(job.samples))
    before = hb.memory.read(job.base, t.n * record_bytes(t.q))
    reads, writes, go_before = len(hb.rd[ctx].requests), len(hb.wr[ctx].requests), len(hb.core.go)
    count = len(hb.port.results)
    job.rd_base = (reads, len(hb.rd[ctx].beat_cycles))
    job.go_base = go_before
    hb.port.job = job
    await bench.until(lambda: len(hb.port.results) > count, JOB_TIMEOUT, f"result of {job}")
    result = hb.port.results[-1]
    seen = (result["error"], result["detail"])
    assert seen == expect, f"{job}: error/detail {seen}, expected {expect}"
    new = hb.rd[ctx].requests[reads:]
    assert all(r.sent == r.beats for r in new), f"{job}: result before every read beat"
    requested = sum(r.length for r in new)
    ahead = 32 * job.d
    assert requested <= ahead + 32 < job.e * job.d, \
        f"{job}: {requested} of {job.e * job.d} sample bytes requested after the read stopped"
    assert len(hb.core.go) == go_before, f"{job}: go after its sample read stopped"
    assert len(hb.wr[ctx].requests) == writes, f"{job}: write-back after its sample read stopped"
    assert hb.memory.read(job.base, t.n * record_bytes(t.q)) == before, f"{job}: record written"


@cocotb.test()
async def qam_read_stops(dut):
    # A paced sample read stops requesting after a failed request and at the deadline, takes every beat it
    # asked for, and the next job of the context then reads and adds its own samples only
    hb = await harq_bench(dut, 2500)
    for port in hb.rd:
        port.rsp_valid_p, port.latency = 0.5, (10, 30)
    name = TABLES[hb.lay.build][0]
    q = load_table(CODES / f"{name}.json").q
    for mod in build_mods(q):
        for ctx in (0, 1):
            job = qam_job(hb, name, mod, ctx=ctx, harq_en=True, e=300)
            job.read_fault = ("samples", 0)
            await run_qam_fault(hb, job, (0x01, 3))
            await run_qam(hb, qam_job(hb, name, mod, ctx=ctx, harq_en=True, rv=1))

            job = qam_job(hb, name, mod, ctx=ctx, harq_en=True, e=300)
            job.passed_at = (2, 3, 0)
            await run_qam_fault(hb, job, (0, 0))
            assert job.passed_cycle is not None, f"{job}: deadline never raised"
            await run_qam(hb, qam_job(hb, name, mod, ctx=ctx, harq_en=True, rv=2))
    hb.finish()


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_harq_qam(build):
    irb_unit.run("irb_harq", build, "test_harq_qam")
