# irb_enc: staircase encoding and rate matching against irbmodel, codewords checked with galois
import json
import math
import subprocess
import sys

import cocotb
import pytest

import irb_unit
from irb_ports import Bench, ColumnPort, Memory, ReadPort, RowPort, Shapes, WritePort, beat_count
from irbmodel.codes import load_table
from irbmodel.encoder import encode
from irbmodel.ratematch import circular_buffer, pack_bits, rate_match

CODES = irb_unit.ROOT / "dv" / "codes"
TABLES = {"small": ("c64_142_small",), "large": ("c64_142_large", "c64_378_large", "c256_106_large", "c64_142_small")}
ERR_READ, ERR_WRITE, ERR_FIELD, ERR_LENGTH = 0x01, 0x02, 0x06, 0x07
JOB_TIMEOUT = 20000

QUIET = ("o_job_ready", "o_done_valid", "o_row_req", "o_col_req", "o_rd_req_valid", "o_rd_rsp_ready",
         "o_wr_req_valid", "o_wr_data_valid")


def info_bytes(info, m, rng):
    bits = [(sym >> i) & 1 for sym in info for i in range(m)]
    data = bytearray(pack_bits(bits))
    spare = -len(bits) % 8
    if spare:
        # The encoder must ignore the unused bits of the last byte
        data[-1] |= (rng.getrandbits(spare) << (8 - spare)) & 0xFF
    return bytes(data)


# Job port

class EncJob:
    def __init__(self, slot, table, s, pn, rv, e, info, src_addr, dst_addr, src_len=None, dst_stream=0,
                 read_fault=None, write_fault=False):
        self.slot, self.table, self.s, self.pn, self.rv, self.e = slot, table, s, pn, rv, e
        self.info, self.src_addr, self.dst_addr = info, src_addr, dst_addr
        m = irb_unit.MBITS[table.q]
        self.info_len = -(-(table.k - s) * m // 8)
        self.src_len = self.info_len if src_len is None else src_len
        self.out_len = -(-e * m // 8)
        self.dst_stream = dst_stream
        self.read_fault, self.write_fault = read_fault, write_fault

    def expected_error(self):
        t = self.table
        for broken, code in ((self.s >= t.k, (ERR_FIELD, 1)), (self.pn >= t.m, (ERR_FIELD, 2)),
                             (self.e == 0, (ERR_FIELD, 3)), (self.dst_stream, (ERR_FIELD, 7)),
                             (self.src_len != self.info_len, (ERR_LENGTH, 2))):
            if broken:
                return code
        if self.read_fault is not None:
            return (ERR_READ, 5)
        if self.write_fault:
            return (ERR_WRITE, 1)
        return (0, 0)

    def __repr__(self):
        t = self.table
        return f"{t.name} S {self.s} PN {self.pn} RV {self.rv} E {self.e}"


class JobPort:
    def __init__(self, lay, rng):
        self.lay, self.rng = lay, rng
        self.shapes = Shapes(lay)
        self.results = []
        self.reset()

    def reset(self):
        self.job = None
        self.active = None
        self.done_ready = 0
        self.done_first = None

    def drive(self, bench):
        bus, job = bench.bus, self.job
        bus.set("i_job_valid", int(job is not None))
        if job is not None:
            t = job.table
            bus.set("i_job_slot", job.slot)
            bus.set("i_job_par", self.shapes.pack_par(t))
            bus.set("i_job_s", job.s)
            bus.set("i_job_pn", job.pn)
            bus.set("i_job_rv", job.rv)
            bus.set("i_job_e", job.e)
            bus.set("i_job_dst_stream", job.dst_stream)
            bus.set("i_job_src_addr", job.src_addr)
            bus.set("i_job_src_len", job.src_len)
            bus.set("i_job_dst_addr", job.dst_addr)
        self.done_ready = int(self.rng.random() < 0.6)
        bus.set("i_done_ready", self.done_ready)

    def sample(self, bench):
        bus, cycle = bench.bus, bench.cycle
        done = bus.get("o_done_valid")
        if self.active is None:
            assert not done, f"cycle {cycle}: o_done_valid without a job"
        else:
            if done and self.done_first is None:
                self.done_first = cycle
            if done and self.done_ready:
                self.results.append(dict(job=self.active, accepted=self.accepted, cycle=cycle,
                                         first=self.done_first, error=bus.get("o_done_error"),
                                         detail=bus.get("o_done_detail"), start=bus.get("o_done_start_ts"),
                                         stop=bus.get("o_done_stop_ts"), end=bus.get("o_done_end_ts")))
                self.active = None
                self.done_first = None
        if self.job is not None and bus.get("o_job_ready"):
            self.active, self.job = self.job, None
            self.accepted = cycle


class EncBench:
    def __init__(self, dut, seed):
        self.lay = irb_unit.current_layout()
        self.bench = Bench(dut, seed + irb_unit.BUILDS.index(self.lay.build), quiet_in_reset=QUIET)
        self.rng = self.bench.rng
        self.memory = Memory()
        self.tables = {}
        self.read_fault = None
        self.write_fault = False
        self.rd = self.bench.add(ReadPort(self.memory, self.rng, errors=self.rd_errors))
        self.wr = self.bench.add(WritePort(self.memory, self.rng, errors=self.wr_errors))
        self.rows = self.bench.add(RowPort(self.rng, self.lay, self.tables))
        self.cols = self.bench.add(ColumnPort(self.rng, self.lay, self.tables))
        self.port = self.bench.add(JobPort(self.lay, self.rng))
        self.galois_pending = []
        self.next_addr = 0x40000
        self.jobs_checked = 0
        self.codewords_checked = 0

    def rd_errors(self, addr, length):
        return self.read_fault

    def wr_errors(self, addr, length):
        return self.write_fault

    def place(self, length):
        addr = self.next_addr + self.rng.randrange(16)
        self.next_addr = (addr + length + 0x80) & ~0xF
        return addr

    def job(self, name, s=0, pn=0, rv=0, e=None, slot=None, **kwargs):
        table = load_table(CODES / f"{name}.json")
        slot = self.rng.randrange(4) if slot is None else slot
        ncb = table.k - min(s, table.k - 1) + table.m - min(pn, table.m - 1)
        e = ncb if e is None else e
        info = [self.rng.randrange(table.q) for _ in range(max(table.k - s, 0))]
        m = irb_unit.MBITS[table.q]
        src_addr = self.place(len(info) * m // 8 + 1)
        dst_addr = self.place(-(-e * m // 8))
        job = EncJob(slot, table, s, pn, rv, e, info, src_addr, dst_addr, **kwargs)
        job.code = name
        return job

    async def run(self, job):
        bench, m = self.bench, irb_unit.MBITS[job.table.q]
        self.tables[job.slot] = job.table
        self.memory.write(job.src_addr, info_bytes(job.info, m, self.rng))
        guard = bytes(self.rng.getrandbits(8) for _ in range(job.out_len + 32))
        self.memory.write(job.dst_addr - 16, guard)
        self.read_fault, self.write_fault = job.read_fault, job.write_fault
        reads, writes = len(self.rd.requests), len(self.wr.requests)
        rows_before, cols_before = len(self.rows.asked), len(self.cols.asked)
        count = len(self.port.results)

        self.port.job = job
        await bench.until(lambda: len(self.port.results) > count, JOB_TIMEOUT, f"result of {job}")
        result = self.port.results[-1]
        reads, writes = self.rd.requests[reads:], self.wr.requests[writes:]
        assert all(r.sent == r.beats for r in reads), f"{job}: result before every read beat returned"
        error = job.expected_error()
        seen = (result["error"], result["detail"])
        assert seen == error, f"{job}: error/detail {seen}, expected {error}"

        if error[0] in (ERR_FIELD, ERR_LENGTH):
            assert not reads and not writes, f"{job}: failed its checks but made {reads} {writes}"
            assert not self.rows.asked[rows_before:] and not self.cols.asked[cols_before:]
            assert result["start"] == result["stop"] == result["end"], f"{job}: timestamps {result}"
            assert bench.now(result["accepted"]) <= result["start"] <= bench.now(result["cycle"])
            return

        assert [(r.addr, r.length) for r in reads] == [(job.src_addr, job.src_len)], f"{job}: reads {reads}"
        assert result["start"] == bench.now(reads[0].cycle), f"{job}: START_TS"
        if error[0] == ERR_READ:
            assert not writes, f"{job}: output written after a read error"
            return

        # Output bytes against the model and the galois codeword
        t = job.table
        assert [(w.addr, w.length) for w in writes] == [(job.dst_addr, job.out_len)], f"{job}: writes {writes}"
        write = writes[0]
        assert write.done_cycle <= result["first"], f"{job}: result before the write's done"
        assert result["end"] == bench.now(write.done_cycle), f"{job}: END_TS"
        assert result["stop"] == bench.now(write.beat_cycles[-1]), f"{job}: STOP_TS"
        if error[0] == ERR_WRITE:
            return
        codeword = encode(t, job.info + [0] * job.s)
        got = bytes(write.data[:job.out_len])
        self.galois_pending.append((job, got, codeword))
        want = pack_bits(rate_match(t, codeword, job.s, job.pn, job.rv, job.e))
        if got != want:
            diff = next(i for i in range(len(want)) if got[i] != want[i])
            raise AssertionError(f"{job}: output byte {diff} is {got[diff]:02x}, expected {want[diff]:02x} "
                                 f"(symbol {diff * 8 // m})")
        tail = int.from_bytes(bytes(write.data), "little") >> (job.e * m)
        assert tail == 0, f"{job}: bits past E m are not zero"
        before = self.memory.read(job.dst_addr - 16, 16)
        after = self.memory.read(job.dst_addr + job.out_len, 16)
        assert before == guard[:16] and after == guard[16 + job.out_len:32 + job.out_len]

        # Table ports
        assert self.cols.asked[cols_before:] == [(job.slot, c) for c in range(t.k - job.s)], f"{job}: columns"
        assert self.rows.asked[rows_before:] == [(job.slot, p) for p in range(t.m)], f"{job}: rows"
        self.jobs_checked += 1


    def check_codewords(self):
        """Solves every codeword with galois in a separate interpreter and checks the outputs against it.

        We run galois's linear algebra outside the simulator because its JIT functions fail to compile
        under the assertion rewriting that cocotb applies.
        """
        requests = [{"code": job.code, "info": job.info + [0] * job.s} for job, _, _ in self.galois_pending]
        assert requests, "no codeword to check"
        proc = subprocess.run([sys.executable, str(irb_unit.UNIT_DIR / "galois_solve.py")],
                              input=json.dumps(requests), capture_output=True, text=True, timeout=300)
        assert proc.returncode == 0, f"galois solve failed: {proc.stderr[-2000:]}"
        answers = json.loads(proc.stdout)
        assert len(answers) == len(requests)
        for (job, got, codeword), answer in zip(self.galois_pending, answers):
            assert answer["syndrome_zero"], f"{job}: H v^T is not zero for the solved codeword"
            assert answer["codeword"] == codeword, f"{job}: model codeword differs from the galois solve"
            want = pack_bits(rate_match(job.table, answer["codeword"], job.s, job.pn, job.rv, job.e))
            assert got == want, f"{job}: output differs from the galois codeword"
            self.codewords_checked += 1
        self.galois_pending = []

    def finish(self, quiet_reset=False):
        if self.galois_pending:
            self.check_codewords()
        self.bench.finish(quiet_reset)


async def enc_bench(dut, seed):
    eb = EncBench(dut, seed)
    await eb.bench.start()
    return eb


def random_shape(rng, table):
    s = rng.choice([0, 0, table.k - 1, rng.randrange(table.k)])
    pn = rng.choice([0, 0, table.m - 1, rng.randrange(table.m)])
    ncb = len(circular_buffer(table, s, pn))
    e = rng.choice([ncb, ncb, 1, rng.randint(1, ncb), rng.randint(ncb + 1, 3 * ncb)])
    return s, pn, e


# Tests

@cocotb.test()
async def encode_every_code(dut):
    eb = await enc_bench(dut, 100)
    names = TABLES[eb.lay.build]
    for name in names:
        table = load_table(CODES / f"{name}.json")
        await eb.run(eb.job(name))
        for rv in range(4):
            ncb = len(circular_buffer(table, 0, 0))
            await eb.run(eb.job(name, rv=rv, e=ncb + ncb // 2))
    assert eb.jobs_checked == 5 * len(names)
    eb.finish()

@cocotb.test()
async def shortening_puncturing_repetition(dut):
    eb = await enc_bench(dut, 200)
    names = TABLES[eb.lay.build]
    for n in range(24 if eb.lay.build == "small" else 28):
        name = names[n % len(names)]
        table = load_table(CODES / f"{name}.json")
        s, pn, e = random_shape(eb.rng, table)
        await eb.run(eb.job(name, s=s, pn=pn, rv=eb.rng.randrange(4), e=e))
    assert eb.jobs_checked >= 24
    eb.finish()

@cocotb.test()
async def job_errors(dut):
    eb = await enc_bench(dut, 300)
    name = TABLES[eb.lay.build][0]
    table = load_table(CODES / f"{name}.json")
    k, m = table.k, table.m
    cases = [
        dict(s=k), dict(pn=m), dict(e=0), dict(dst_stream=1), dict(src_len=1),
        dict(s=k, e=0), dict(pn=m, e=0, dst_stream=1), dict(e=0, dst_stream=1, src_len=3),
        dict(dst_stream=1, src_len=5), dict(s=k + 3, src_len=7),
    ]
    for case in cases:
        src_len = case.pop("src_len", None)
        job = eb.job(name, **case)
        if src_len is not None:
            job.src_len = job.info_len + src_len
        await eb.run(job)
        await eb.run(eb.job(name, s=eb.rng.randrange(k), pn=eb.rng.randrange(m), rv=eb.rng.randrange(4)))

    # Transfer errors, each followed by a clean job
    for beat in (0, 2, 100):
        job = eb.job(name, s=eb.rng.randrange(k // 2))
        job.read_fault = min(beat, beat_count(job.info_len) - 1)
        await eb.run(job)
        await eb.run(eb.job(name))
    for _ in range(2):
        await eb.run(eb.job(name, rv=eb.rng.randrange(4), write_fault=True))
        await eb.run(eb.job(name))
    eb.finish()

async def reset_scenario(dut, quiet_reset):
    eb = await enc_bench(dut, 400)
    bench = eb.bench
    name = TABLES[eb.lay.build][-1 if eb.lay.build == "small" else 1]
    for stop_at in ("read", "write"):
        job = eb.job(name)
        eb.tables[job.slot] = job.table
        eb.memory.write(job.src_addr, info_bytes(job.info, irb_unit.MBITS[job.table.q], eb.rng))
        writes = len(eb.wr.requests)
        reads = len(eb.rd.requests)
        eb.port.job = job
        if stop_at == "read":
            await bench.until(lambda: len(eb.rd.requests) > reads, 200, "read request")
        else:
            await bench.until(lambda: len(eb.wr.requests) > writes and eb.wr.requests[-1].beat_cycles,
                              4000, "first output beat")
        await bench.cycles(eb.rng.randint(0, 6))
        await bench.reset(eb.rng.randint(1, 3))

        # A job offered in the first cycle after reset
        job = eb.job(name, s=3, pn=2, rv=1)
        await eb.run(job)
        assert eb.port.results[-1]["accepted"] <= bench.cycle, "job not taken after reset"
    eb.finish(quiet_reset)


@cocotb.test()
async def reset_in_mid_job(dut):
    await reset_scenario(dut, False)


@cocotb.test()
async def outputs_low_in_reset(dut):
    await reset_scenario(dut, True)


@cocotb.test()
async def whole_beat_outputs(dut):
    # E m a multiple of 128, so the last beat is full and there is nothing left to flush
    eb = await enc_bench(dut, 600)
    eb.wr.req_ready_p = eb.wr.data_ready_p = 1.0
    jobs = 0
    for name in TABLES[eb.lay.build]:
        table = load_table(CODES / f"{name}.json")
        m = irb_unit.MBITS[table.q]
        step = 128 // math.gcd(128, m)
        for e in (step, 2 * step, 3 * step):
            await eb.run(eb.job(name, rv=eb.rng.randrange(4), e=e))
            jobs += 1
    assert eb.jobs_checked == jobs
    eb.finish()


# An RTL assertion can stop the simulator here, so this test runs last
@cocotb.test()
async def empty_buffer_job_then_clean_job(dut):
    eb = await enc_bench(dut, 500)
    name = TABLES[eb.lay.build][0]
    table = load_table(CODES / f"{name}.json")
    await eb.run(eb.job(name, s=table.k, pn=table.m, e=0))
    await eb.run(eb.job(name, s=38, pn=34, e=70))
    eb.finish()

@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_enc(build):
    irb_unit.run("irb_enc", build, "test_enc")
