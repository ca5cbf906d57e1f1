# irb_harq: de-rate-matching, HARQ combining and write-back against irbmodel
from collections import deque

import cocotb
import pytest

import irb_unit
import qam_unit
from irb_ports import Bench, ColumnPort, Memory, ReadPort, Shapes, WritePort, beat_count
from irbmodel.chan import hard_decision_mod
from irbmodel.codes import load_table
from irbmodel.harq import ModulationStates, pack_process, process_bytes, process_words, record_bits, unpack_process
from irbmodel.params import COUNT_MAX, SUM_MAX, SUM_MIN
from irbmodel.ratematch import circular_buffer, derate

CODES = irb_unit.ROOT / "dv" / "codes"
TABLES = {"small": ("c64_142_small",), "large": ("c64_142_large", "c256_106_large", "c64_378_large")}
ERR_READ, ERR_WRITE, ERR_FIELD, ERR_LENGTH, ERR_STREAM_LENGTH = 0x01, 0x02, 0x06, 0x07, 0x09
ERR_MISSING_PACKET, DETAIL_MISSING_DEADLINE = 0x0A, 2
DETAIL_MOD, DETAIL_MOD_STATE = 8, 9
JOB_TIMEOUT = 30000
CTX_N = 2
SMP_LANES = 3
SAMPLES_W = irb_unit.MBITS_MAX * irb_unit.SUM_W + irb_unit.COUNT_W + 1

# The valids come from state that the reset clears, and irb_harq does not gate its outputs with the reset
# itself, because every receiver is reset at the same edge. Its readies are free in reset.
QUIET = ("o_done_valid", "o_go_valid", "o_col_req", "o_rd_req_valid", "o_wr_req_valid", "o_wr_data_valid",
         "o_smp_valid", "o_init_valid")


def signed_bytes(values):
    return bytes(v & 0xFF for v in values)


class HarqJob:
    def __init__(self, code, table, ctx, slot, s, pn, rv, e, samples, stream, src_addr, base, harq_en,
                 combine, max_iter=10, src_len=None, mod=qam_unit.BPSK, proc=0):
        self.code, self.table, self.ctx, self.slot = code, table, ctx, slot
        self.s, self.pn, self.rv, self.e = s, pn, rv, e
        self.samples, self.stream, self.src_addr = samples, stream, src_addr
        self.base, self.harq_en, self.combine, self.max_iter = base, harq_en, combine, max_iter
        self.m = irb_unit.MBITS[table.q]
        # Samples per symbol, D; a modulation the field does not take fails before any sample is read
        self.mod = mod
        self.proc = proc
        self.d = qam_unit.dims(table.q, mod) if self.supported else self.m
        self.src_len = e * self.d if src_len is None else src_len
        # The process's modulation state differs from mod (FIELD 9), from the bench's account of it
        self.state_conflict = False
        self.read_fault = None
        self.write_fault = False
        self.tlast_at = None
        self.expire_at = None
        # (read requests, read beats, hold) of this job after which irb_host ends it with DEADLINE_PASSED, or
        # "go". With hold the core takes no samples for that many cycles first, so the engine is left waiting
        # for its writes to drain.
        self.passed_at = None
        self.hold_from = None
        self.passed_cycle = None
        self.rd_base = (0, 0)
        self.go_base = 0

    @property
    def supported(self):
        return self.mod in qam_unit.mods_of(self.table.q)

    def check_error(self):
        t = self.table
        for broken, code in ((self.s >= t.k, (ERR_FIELD, 1)), (self.pn >= t.m, (ERR_FIELD, 2)),
                             (self.e == 0, (ERR_FIELD, 3)), (self.max_iter == 0, (ERR_FIELD, 4)),
                             (self.combine and not self.harq_en, (ERR_FIELD, 5)),
                             (self.stream and self.ctx == 0, (ERR_FIELD, 6)),
                             (not self.supported, (ERR_FIELD, DETAIL_MOD)),
                             (self.combine and self.state_conflict, (ERR_FIELD, DETAIL_MOD_STATE)),
                             (not self.stream and self.src_len != self.e * self.d, (ERR_LENGTH, 1))):
            if broken:
                return code
        return None

    def __repr__(self):
        source = "stream" if self.stream else "memory"
        mod = "" if self.mod == qam_unit.BPSK else f" MOD {self.mod}"
        return (f"{self.code} ctx {self.ctx} {source} S {self.s} PN {self.pn} RV {self.rv} E {self.e} "
                f"harq_en {int(self.harq_en)} combine {int(self.combine)}{mod}")


# Core sample and hard-decision ports

class Core:
    def __init__(self, rng, lay):
        self.rng, self.lay = rng, lay
        self.samples = [dict() for _ in range(CTX_N)]
        self.decisions = [dict() for _ in range(CTX_N)]
        self.go = []
        self.last_write = [None] * CTX_N
        self.violations = []
        self.smp_ready_p = 0.8
        self.init_ready_all = False
        self.init_mask = (1 << CTX_N) - 1
        self.reset()

    def reset(self):
        self.smp_ready = 0
        self.init_ready = 0

    def clear(self, ctx):
        self.samples[ctx] = {}
        self.decisions[ctx] = {}

    def drive(self, bench):
        self.smp_ready = int(self.rng.random() < self.smp_ready_p)
        self.init_ready = (1 << CTX_N) - 1 if self.init_ready_all else self.rng.getrandbits(CTX_N)
        self.init_ready &= self.init_mask
        bench.bus.set("i_smp_ready", self.smp_ready)
        bench.bus.set("i_init_ready", self.init_ready)

    def sample(self, bench):
        bus, lay, cycle = bench.bus, self.lay, bench.cycle
        smp_lanes, init_lanes = bus.get("o_smp_valid"), bus.get("o_init_valid")
        if smp_lanes:
            ctx = bus.get("o_smp_ctx")
            banks = [bus.get("o_smp_bank", l, lay.bank_w) for l in range(SMP_LANES) if smp_lanes >> l & 1]
            if len(set(banks)) != len(banks):
                self.violations.append(f"cycle {cycle}: sample lanes {smp_lanes:b} share a bank {banks}")
            if not self.init_ready >> ctx & 1:
                self.violations.append(f"cycle {cycle}: samples offered while context {ctx}'s decisions are held")
        # The hard decisions of the lanes are written in the cycle their samples are taken
        taken = smp_lanes if self.smp_ready else 0
        if taken:
            self.last_write[bus.get("o_smp_ctx")] = cycle
        if init_lanes != taken or (taken and bus.get("o_init_ctx") != bus.get("o_smp_ctx")):
            self.violations.append(f"cycle {cycle}: decision lanes {init_lanes:b}, sample lanes taken {taken:b}")
        for l in range(SMP_LANES):
            if taken >> l & 1:
                key = (bus.get("o_smp_bank", l, lay.bank_w), bus.get("o_smp_addr", l, lay.addr_w))
                self.samples[bus.get("o_smp_ctx")][key] = bus.get("o_smp_data", l, SAMPLES_W)
            if init_lanes >> l & 1:
                ctx = bus.get("o_init_ctx")
                if self.init_ready >> ctx & 1:
                    self.decisions[ctx][bus.get("o_init_col", l, lay.col_w)] = bus.get("o_init_sym", l, lay.sym_w)
        if bus.get("o_go_valid"):
            self.go.append((bench.cycle, bus.get("o_go_ctx")))


# Input stream

class Stream:
    def __init__(self, rng):
        self.rng = rng
        self.beats = deque()
        self.violations = []
        self.accepted = 0
        self.offer_p, self.hold_p = 0.85, 0.3
        self.beat_cycles = []
        self.reset()

    def reset(self):
        self.beats = deque()
        self.offered = None
        self.hold = 0
        self.stream_job = False
        self.expire_at = None
        self.ends_early = False
        self.taken = 0

    def load(self, job):
        data = job.samples
        count = -(-len(data) // 8)
        beats = []
        for b in range(count):
            chunk = data[8 * b:8 * b + 8]
            word = int.from_bytes(signed_bytes(chunk) + self.rng.randbytes(8 - len(chunk)), "little")
            beats.append(word)
        last = count - 1 if job.tlast_at is None else job.tlast_at
        while len(beats) <= last:
            beats.append(self.rng.getrandbits(64))
        self.last_beat = count - 1
        self.beats = deque((word, int(b == last), b) for b, word in enumerate(beats[:last + 1]))
        self.stream_job = True
        self.expire_at = job.expire_at
        self.ends_early = job.read_fault is not None or job.check_error() is not None
        self.taken = 0

    def drive(self, bench):
        bus = bench.bus
        self.hold = int(bool(self.beats) and self.rng.random() < self.hold_p)
        bus.set("i_strm_hold_last", self.hold)
        self.offered = self.beats[0] if self.beats and self.rng.random() < self.offer_p else None
        bus.set("i_strm_valid", int(self.offered is not None))
        word, last, _ = self.offered if self.offered else (self.rng.getrandbits(64), self.rng.getrandbits(1), 0)
        bus.set("i_strm_data", word)
        bus.set("i_strm_last", last)

    def sample(self, bench):
        ready = bench.bus.get("o_strm_ready")
        if ready and not self.stream_job:
            self.violations.append(f"cycle {bench.cycle}: o_strm_ready high without a stream job")
        if self.offered is not None and ready:
            _, last, index = self.offered
            # Beats after the job's own last beat, and beats of a job whose deadline has passed or that ended
            # on a read error, are a drain, which the hold does not cover
            expired = self.expire_at is not None and self.taken >= self.expire_at
            drain = expired or self.ends_early
            if self.hold and index <= self.last_beat and (last or index == self.last_beat) and not drain:
                self.violations.append(f"cycle {bench.cycle}: last beat {index} taken while held")
            self.beats.popleft()
            self.beat_cycles.append(bench.cycle)
            self.accepted += 1
            self.taken += 1


class CountingReadPort(ReadPort):
    """A read client port that also keeps the cycle of every accepted response beat."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.beat_cycles = []

    def sample(self, bench):
        if self.offered is not None and self.look(bench, "o_rd_rsp_ready"):
            self.beat_cycles.append(bench.cycle)
        super().sample(bench)


# Deadline flags from irb_host

class Deadlines:
    """i_expire of each context: a stream job's deadline before its last beat, or a memory job that irb_host
    has ended with DEADLINE_PASSED. The flag is random on a context without a job, where no engine may act on
    it, and stays up once raised, as irb_host holds it until the next dispatch."""

    def __init__(self, rng, stream, port, reads, core):
        self.rng, self.stream, self.port, self.reads, self.core = rng, stream, port, reads, core

    def reset(self):
        pass

    def passed(self, bench, job):
        if job.passed_at == "go":
            return any(ctx == job.ctx for _, ctx in self.core.go[job.go_base:])
        requests, beats, hold = job.passed_at
        port = self.reads[job.ctx]
        up = (len(port.requests) - job.rd_base[0] >= requests and
              len(port.beat_cycles) - job.rd_base[1] >= beats)
        if up and hold:
            if job.hold_from is None:
                job.hold_from, self.core.smp_ready_p = bench.cycle, 0.0
            up = bench.cycle - job.hold_from >= hold
            if up:
                self.core.smp_ready_p = 0.8
        if up and job.passed_cycle is None:
            job.passed_cycle = bench.cycle
        return up

    def drive(self, bench):
        expire = 0
        for ctx in range(CTX_N):
            offered = self.port.job if self.port.job is not None and self.port.job.ctx == ctx else None
            job = self.port.active.get(ctx, offered)
            if ctx == 1 and self.stream.stream_job:
                up = self.stream.expire_at is not None and self.stream.taken >= self.stream.expire_at
            elif job is None:
                up = self.rng.getrandbits(1)
            else:
                up = not job.stream and job.passed_at is not None and self.passed(bench, job)
            expire |= int(up) << ctx
        bench.bus.set("i_expire", expire)

    def sample(self, bench):
        pass


# Job port

class JobPort:
    def __init__(self, lay, rng, core):
        self.lay, self.rng, self.core = lay, rng, core
        self.shapes = Shapes(lay)
        self.results = []
        self.reset()

    def reset(self):
        self.job = None
        self.active = {}
        self.done_ready = 0
        self.base_wr = 0

    def drive(self, bench):
        bus, job = bench.bus, self.job
        bus.set("i_job_valid", int(job is not None))
        if job is not None:
            bus.set("i_job_ctx", job.ctx)
            bus.set("i_job_slot", job.slot)
            bus.set("i_job_par", self.shapes.pack_par(job.table))
            bus.set("i_job_s", job.s)
            bus.set("i_job_pn", job.pn)
            bus.set("i_job_rv", job.rv)
            bus.set("i_job_e", job.e)
            bus.set("i_job_max_iter", job.max_iter)
            bus.set("i_job_src_stream", int(job.stream))
            bus.set("i_job_src_addr", job.src_addr)
            bus.set("i_job_src_len", job.src_len)
            bus.set("i_job_harq_en", int(job.harq_en))
            bus.set("i_job_harq_combine", int(job.combine))
            bus.set("i_job_harq_base", job.base)
            bus.set("i_job_proc", job.proc)
            bus.set("i_job_mod", job.mod)
        self.done_ready = int(self.rng.random() < 0.6)
        bus.set("i_done_ready", self.done_ready)

    def sample(self, bench):
        bus, cycle = bench.bus, bench.cycle
        done = bus.get("o_done_valid")
        if done:
            ctx = bus.get("o_done_ctx")
            assert ctx in self.active, f"cycle {cycle}: o_done_valid on context {ctx} without a job"
            if self.done_ready:
                self.results.append(dict(job=self.active.pop(ctx), cycle=cycle, ctx=ctx,
                                         error=bus.get("o_done_error"), detail=bus.get("o_done_detail")))
        if self.job is not None and bus.get("o_job_ready"):
            job, self.job = self.job, None
            assert job.ctx not in self.active, f"cycle {cycle}: second job taken on context {job.ctx}"
            self.active[job.ctx] = job
            self.core.clear(job.ctx)


class ProcStates:
    """i_harq_base_wr, and the bench's account of each process's modulation state (None while unknown).

    watch = (write port, record address, cycles after): a HARQ_BASE write of the process that many cycles after
    the done of the write-back to that address.
    """

    def __init__(self, wr, port):
        self.wr, self.port = wr, port
        self.reset()

    def reset(self):
        self.states = ModulationStates()
        self.pulses = {}
        self.log = []
        self.watch = None

    def drive(self, bench):
        # A test may also ask for a write through the job port's base_wr, for one cycle
        mask = self.pulses.pop(bench.cycle, 0) | self.port.base_wr
        self.port.base_wr = 0
        if self.watch is not None:
            port, base, proc, after = self.watch
            if any(r.addr == base and getattr(r, "done_cycle", None) == bench.cycle - after for r in port.requests):
                mask |= 1 << proc
                self.watch = None
        bench.bus.set("i_harq_base_wr", mask)
        for proc in range(16):
            if mask >> proc & 1:
                self.states.base_written(proc)
                self.log.append((bench.cycle, proc))

    def sample(self, bench):
        pass

    def written_back(self, job, ok, done_cycle):
        """A write-back's end, then the base writes of its cycle and later, which leave the state unknown."""
        self.states.write_back(job.proc, job.mod, ok)
        if any(proc == job.proc and cycle >= done_cycle for cycle, proc in self.log):
            self.states.base_written(job.proc)


class HarqBench:
    def __init__(self, dut, seed):
        self.lay = irb_unit.current_layout()
        self.shapes = Shapes(self.lay)
        self.bench = Bench(dut, seed + irb_unit.BUILDS.index(self.lay.build), quiet_after_reset_edge=QUIET)
        self.rng = self.bench.rng
        self.memory = Memory()
        self.tables = {}
        self.job_now = None
        self.rd = [self.bench.add(CountingReadPort(self.memory, self.rng, index=c, errors=self.rd_errors(c)))
                   for c in range(CTX_N)]
        self.wr = [self.bench.add(WritePort(self.memory, self.rng, index=c, errors=self.wr_errors))
                   for c in range(CTX_N)]
        self.cols = self.bench.add(ColumnPort(self.rng, self.lay, self.tables))
        self.core = self.bench.add(Core(self.rng, self.lay))
        self.stream = self.bench.add(Stream(self.rng))
        self.port = self.bench.add(JobPort(self.lay, self.rng, self.core))
        self.deadlines = self.bench.add(Deadlines(self.rng, self.stream, self.port, self.rd, self.core))
        self.procs = self.bench.add(ProcStates(self.wr, self.port))
        self.next_addr = 0x80000
        self.checked = 0

    def rd_errors(self, ctx):
        def errors(addr, length):
            job = self.job_now
            if job is None or job.read_fault is None:
                return None
            kind, beat = job.read_fault
            wanted = job.base if kind == "records" else job.src_addr
            if addr == wanted:
                return min(beat, beat_count(length) - 1)
            return None
        return errors

    def wr_errors(self, addr, length):
        return self.job_now is not None and self.job_now.write_fault

    def place(self, length, align=1):
        addr = self.next_addr + self.rng.randrange(16 // align) * align
        self.next_addr = (addr + length + 0x80) & ~0xF
        return addr

    def job(self, name, ctx=0, stream=False, s=0, pn=0, rv=0, e=None, harq_en=False, combine=False, base=None,
            slot=None, samples=None, **kwargs):
        table = load_table(CODES / f"{name}.json")
        mod = kwargs.get("mod", qam_unit.BPSK)
        m = qam_unit.dims(table.q, mod) if mod in qam_unit.mods_of(table.q) else irb_unit.MBITS[table.q]
        ncb = len(circular_buffer(table, min(s, table.k - 1), min(pn, table.m - 1)))
        e = ncb if e is None else e
        if samples is None:
            samples = [self.rng.randint(-128, 127) for _ in range(e * m)]
        src_addr = self.place(e * m)
        if base is None:
            base = self.place(table.n * record_bits(table.q) // 8, align=16)
        slot = self.rng.randrange(4) if slot is None else slot
        return HarqJob(name, table, ctx, slot, s, pn, rv, e, samples, stream, src_addr, base, harq_en, combine,
                       **kwargs)

    def store_process(self, job, sums=None, counts=None):
        q, n, m = job.table.q, job.table.n, job.m
        sums = sums or [[self.rng.randint(SUM_MIN, SUM_MAX) for _ in range(m)] for _ in range(n)]
        counts = counts or [self.rng.randint(0, COUNT_MAX) for _ in range(n)]
        self.memory.write(job.base, process_bytes(q, pack_process(q, sums, counts)))

    async def run(self, job):
        bench, t = self.bench, job.table
        q, n, m = t.q, t.n, job.m
        self.tables[job.slot] = t
        self.job_now = job
        self.memory.write(job.src_addr, signed_bytes(job.samples))
        rec_bytes = record_bits(q) // 8
        stored_image = self.memory.read(job.base, n * rec_bytes)
        stored = unpack_process(q, process_words(q, stored_image), job.mod) if job.combine and job.supported \
            else None
        reads = [len(p.requests) for p in self.rd]
        writes = [len(p.requests) for p in self.wr]
        go_before = len(self.core.go)
        count = len(self.port.results)
        # A job that fails its checks never takes a packet, so none is offered, except that a stream job of the
        # urgent context consumes its packet before it ends (interface specification, Completion records)
        if job.stream and (job.check_error() is None or (job.ctx == 1 and job.mod != qam_unit.BPSK)):
            self.stream.load(job)
        job.rd_base = (len(self.rd[job.ctx].requests), len(self.rd[job.ctx].beat_cycles))
        job.go_base = go_before
        job.state_conflict = self.procs.states.conflicts(job.proc, job.mod)
        state_before = self.procs.states.state[job.proc]

        self.port.job = job
        await bench.until(lambda: len(self.port.results) > count, JOB_TIMEOUT, f"result of {job}")
        result = self.port.results[-1]
        if self.stream.stream_job:
            await bench.until(lambda: not self.stream.beats, 300, f"stream packet of {job} consumed")
            self.stream.stream_job = False
        new_reads = [p.requests[r:] for p, r in zip(self.rd, reads)]
        new_writes = [p.requests[w:] for p, w in zip(self.wr, writes)]
        go = self.core.go[go_before:]
        other = 1 - job.ctx
        assert not new_reads[other] and not new_writes[other], f"{job}: transfers on the other context's ports"
        assert result["ctx"] == job.ctx, f"{job}: o_done_ctx {result['ctx']}"
        assert all(r.sent == r.beats for r in new_reads[job.ctx]), f"{job}: result before every read beat"

        # Expected error
        error = job.check_error()
        if error is None and job.read_fault is not None:
            error = (ERR_READ, 4 if job.read_fault[0] == "records" else 3)
        if error is None and job.stream and job.tlast_at is not None:
            error = (ERR_STREAM_LENGTH, 1 if job.tlast_at < self.stream.last_beat else 2)
        if error is None and job.stream and job.expire_at is not None and job.expire_at <= self.stream.last_beat:
            error = (ERR_MISSING_PACKET, DETAIL_MISSING_DEADLINE)
        if error is None and job.write_fault and job.harq_en:
            error = (ERR_WRITE, 2)
        seen = (result["error"], result["detail"])
        assert seen == (error or (0, 0)), (f"{job}: error/detail {seen}, expected {error or (0, 0)} "
                                           f"(process {job.proc} state {state_before})")
        if error and error[0] in (ERR_FIELD, ERR_LENGTH):
            assert not new_reads[job.ctx] and not new_writes[job.ctx] and not go, f"{job}: activity after {error}"
            return

        want_reads = ([(job.base, n * rec_bytes)] if job.combine else []) + \
            ([] if job.stream else [(job.src_addr, job.e * job.d)])
        got_reads = [(r.addr, r.length) for r in new_reads[job.ctx]]
        if job.mod != qam_unit.BPSK:
            # The engine paces a QAM sample read by its buffer room, as requests that follow one another
            got_reads = coalesce(got_reads)
        if error and error[0] == ERR_READ and error[1] == 4:
            want_reads = want_reads[:1]
        if error == (ERR_READ, 3) and job.mod != qam_unit.BPSK and got_reads:
            # Paced requests stop at the error, so a QAM job reads a leading part of its samples
            addr, length = got_reads[-1]
            assert addr == job.src_addr and 0 < length <= job.e * job.d, f"{job}: sample reads {got_reads}"
            want_reads = want_reads[:-1] + [got_reads[-1]]

        # Ended by irb_host before its go: only the reads made by then, no go and no write-back
        if not job.stream and job.passed_at not in (None, "go"):
            want_reads = want_reads[:job.passed_at[0]]
            assert got_reads == want_reads, f"{job}: reads {got_reads} after its deadline, expected {want_reads}"
            assert not go and not new_writes[job.ctx], f"{job}: o_go or write-back after its deadline"
            self.checked += 1
            return None
        assert got_reads == want_reads, f"{job}: reads {got_reads}, expected {want_reads}"
        if error and error[0] in (ERR_READ, ERR_STREAM_LENGTH, ERR_MISSING_PACKET):
            assert not go and not new_writes[job.ctx], f"{job}: o_go or write-back after {error}"
            return

        # Samples and decisions at the core
        assert len(go) == 1 and go[0][1] == job.ctx, f"{job}: o_go pulses {go}"
        sums, counts, shortened = derate(t, job.samples, job.s, job.pn, job.rv, job.e, stored, job.mod)
        store, decisions = self.core.samples[job.ctx], self.core.decisions[job.ctx]
        for col in range(n):
            bank, addr = t.columns[col]
            assert (bank, addr) in store, f"{job}: column {col} never written to the core"
            if job.mod != qam_unit.BPSK:
                check_qam_column(job, col, store[(bank, addr)], decisions.get(col), sums, counts, shortened)
                continue
            got = self.shapes.unpack_samples(store[(bank, addr)])
            want = (sums[col] + [0] * (irb_unit.MBITS_MAX - m), counts[col], int(shortened[col]))
            assert got == want, f"{job}: column {col} samples {got}, expected {want}"
            hd = 0 if shortened[col] or counts[col] == 0 else sum(1 << i for i in range(m) if sums[col][i] > 0)
            assert decisions.get(col) == hd, f"{job}: column {col} decision {decisions.get(col)}, expected {hd}"

        # Write-back
        if job.harq_en:
            assert [(w.addr, w.length) for w in new_writes[job.ctx]] == [(job.base, n * rec_bytes)], \
                f"{job}: write-back {new_writes[job.ctx]}"
            want = process_bytes(q, pack_process(q, sums, counts, job.mod))
            got = bytes(new_writes[job.ctx][0].data[:n * rec_bytes])
            if got != want:
                diff = next(i for i in range(len(want)) if got[i] != want[i])
                raise AssertionError(f"{job}: write-back byte {diff} (column {diff // rec_bytes}) is "
                                     f"{got[diff]:02x}, expected {want[diff]:02x}")
            assert new_writes[job.ctx][0].done_cycle <= result["cycle"], f"{job}: result before the write's done"
            self.procs.written_back(job, error is None, new_writes[job.ctx][0].done_cycle)
        else:
            assert not new_writes[job.ctx], f"{job}: write-back without HARQ_EN"
        self.checked += 1
        return sums, counts

    def finish(self, quiet_reset=False):
        assert not self.stream.violations, "; ".join(self.stream.violations[:5])
        assert not self.core.violations, "; ".join(self.core.violations[:5])
        self.bench.finish(quiet_reset)


def coalesce(reads):
    """(address, length) requests with each request that starts where the one before ends joined to it."""
    out = []
    for addr, length in reads:
        if out and out[-1][0] + out[-1][1] == addr:
            out[-1] = (out[-1][0], out[-1][1] + length)
        else:
            out.append((addr, length))
    return out


def check_qam_column(job, col, word, decision, sums, counts, shortened):
    """A QAM column at the core: D sums of 12 bits, the count, the flag, and the per-dimension decision."""
    q = job.table.q
    got = qam_unit.unpack_samples(word, q, job.mod)
    want = (sums[col], counts[col], int(shortened[col]))
    assert got == want, f"{job}: column {col} samples {got}, expected {want}"
    hd = hard_decision_mod(sums[col], counts[col], shortened[col], q, job.mod)
    assert decision == hd, f"{job}: column {col} sums {sums[col]} count {counts[col]}: decision {decision}, expected {hd}"


async def harq_bench(dut, seed):
    hb = HarqBench(dut, seed)
    await hb.bench.start()
    return hb


def random_shape(rng, table):
    s = rng.choice([0, 0, table.k - 1, rng.randrange(table.k)])
    pn = rng.choice([0, table.m - 1, rng.randrange(table.m)])
    ncb = len(circular_buffer(table, s, pn))
    e = rng.choice([ncb, 1, rng.randint(1, ncb), rng.randint(ncb + 1, 3 * ncb)])
    return s, pn, e


# Tests

@cocotb.test()
async def memory_jobs(dut):
    hb = await harq_bench(dut, 500)
    names = TABLES[hb.lay.build]
    for n in range(12):
        name = names[n % len(names)]
        table = load_table(CODES / f"{name}.json")
        s, pn, e = random_shape(hb.rng, table)
        await hb.run(hb.job(name, ctx=n % 2, s=s, pn=pn, rv=n % 4, e=e, harq_en=n % 3 == 0))
    assert hb.checked == 12
    hb.finish()


@cocotb.test()
async def stream_jobs(dut):
    hb = await harq_bench(dut, 600)
    names = TABLES[hb.lay.build]
    for n in range(10):
        name = names[n % len(names)]
        table = load_table(CODES / f"{name}.json")
        s, pn, e = random_shape(hb.rng, table)
        await hb.run(hb.job(name, ctx=1, stream=True, s=s, pn=pn, rv=(n + 1) % 4, e=e, harq_en=n % 2 == 1))
    assert hb.checked == 10
    hb.finish()


@cocotb.test()
async def combining_chains(dut):
    hb = await harq_bench(dut, 700)
    names = TABLES[hb.lay.build]
    for n, name in enumerate(names * (2 if len(names) == 1 else 1)):
        table = load_table(CODES / f"{name}.json")
        first = hb.job(name, ctx=n % 2, harq_en=True)
        hb.store_process(first)
        await hb.run(first)

        # Retransmissions on the same process, from memory and from the stream
        for rv in (1, 2, 3):
            s, pn, e = random_shape(hb.rng, table)
            stream = rv == 2
            job = hb.job(name, ctx=1 if stream else n % 2, stream=stream, s=s, pn=pn, rv=rv, e=e,
                         harq_en=True, combine=True, base=first.base)
            await hb.run(job)

        # A fresh random process
        job = hb.job(name, ctx=1, harq_en=True, combine=True)
        hb.store_process(job)
        await hb.run(job)
    hb.finish()


@cocotb.test()
async def saturation(dut):
    hb = await harq_bench(dut, 800)
    for name in TABLES[hb.lay.build][:2]:
        table = load_table(CODES / f"{name}.json")
        m = irb_unit.MBITS[table.q]
        ncb = len(circular_buffer(table, 0, 0))
        e = 5 * ncb + 7
        loud = [hb.rng.choice([127, -128, 127, -128, hb.rng.randint(-128, 127)]) for _ in range(e * m)]
        job = hb.job(name, ctx=0, e=e, samples=loud, harq_en=True, combine=True)
        n = table.n
        hb.store_process(job, sums=[[hb.rng.choice([SUM_MAX, SUM_MIN, 500, -500]) for _ in range(m)]
                                    for _ in range(n)],
                         counts=[hb.rng.choice([COUNT_MAX, 14, 12]) for _ in range(n)])
        sums, counts = await hb.run(job)
        assert any(c == COUNT_MAX for c in counts) and any(v in (SUM_MAX, SUM_MIN) for s in sums for v in s)

        # Opposite signs pull saturated sums back inside the range
        quiet = [min(-v, 127) for v in loud[:ncb * m]]
        await hb.run(hb.job(name, ctx=1, stream=True, e=ncb, samples=quiet, harq_en=True, combine=True,
                            base=job.base))
    hb.finish()


@cocotb.test()
async def job_errors(dut):
    hb = await harq_bench(dut, 900)
    name = TABLES[hb.lay.build][0]
    table = load_table(CODES / f"{name}.json")
    k, m = table.k, table.m
    cases = [
        dict(s=k), dict(pn=m), dict(e=0, samples=[]), dict(max_iter=0), dict(combine=True),
        dict(stream=True, ctx=0), dict(src_len=1), dict(s=k, e=0), dict(max_iter=0, combine=True),
        dict(combine=True, stream=True, ctx=0, src_len=3), dict(stream=True, ctx=0, src_len=-1),
    ]
    for case in cases:
        src_len = case.pop("src_len", None)
        max_iter = case.pop("max_iter", 10)
        job = hb.job(name, **{"ctx": 1, **case}, max_iter=max_iter)
        if src_len is not None:
            job.src_len = job.e * job.m + src_len
        await hb.run(job)
        await hb.run(hb.job(name, ctx=hb.rng.randrange(2), harq_en=True, rv=hb.rng.randrange(4)))

    # Read errors on the stored records and on the samples
    for kind, ctx, stream in (("records", 0, False), ("records", 1, True), ("samples", 0, False),
                              ("samples", 1, False), ("records", 1, False)):
        job = hb.job(name, ctx=ctx, stream=stream, harq_en=True, combine=True)
        job.read_fault = (kind, hb.rng.randrange(4))
        hb.store_process(job)
        before = hb.memory.read(job.base, table.n * record_bits(table.q) // 8)
        await hb.run(job)
        assert hb.memory.read(job.base, len(before)) == before, f"{job}: process changed after a read error"
        await hb.run(hb.job(name, ctx=ctx, stream=stream))

    # Write-back errors
    for ctx in (0, 1):
        job = hb.job(name, ctx=ctx, harq_en=True)
        job.write_fault = True
        await hb.run(job)
        await hb.run(hb.job(name, ctx=ctx, harq_en=True))

    # Stream packets of the wrong length
    for tlast in ("early", "missing"):
        job = hb.job(name, ctx=1, stream=True, harq_en=True)
        beats = -(-job.e * job.m // 8)
        job.tlast_at = hb.rng.randrange(beats - 1) if tlast == "early" else beats + hb.rng.randrange(4)
        before = hb.memory.read(job.base, table.n * record_bits(table.q) // 8)
        await hb.run(job)
        assert hb.memory.read(job.base, len(before)) == before, f"{job}: write-back after a stream error"
        await hb.run(hb.job(name, ctx=1, stream=True, harq_en=True))
    hb.finish()


async def reset_scenario(dut, quiet_reset):
    hb = await harq_bench(dut, 1000)
    bench = hb.bench
    name = TABLES[hb.lay.build][-1]
    for stream in (False, True):
        job = hb.job(name, ctx=1, stream=stream, harq_en=True, combine=True)
        hb.store_process(job)
        hb.tables[job.slot] = job.table
        hb.job_now = job
        hb.memory.write(job.src_addr, signed_bytes(job.samples))
        if stream:
            hb.stream.load(job)
        hb.port.job = job
        await bench.until(lambda: len(hb.core.samples[1]) > 20, 3000, "samples at the core")
        await bench.cycles(hb.rng.randint(0, 5))
        await bench.reset(hb.rng.randint(1, 3))

        # A job offered in the first cycle after reset, on a fresh packet
        await hb.run(hb.job(name, ctx=1, stream=stream, harq_en=True))
    hb.finish(quiet_reset)


@cocotb.test()
async def reset_in_mid_job(dut):
    await reset_scenario(dut, False)


@cocotb.test()
async def outputs_low_in_reset(dut):
    await reset_scenario(dut, True)


def check_core(hb, job, stored=None):
    t, m = job.table, job.m
    sums, counts, shortened = derate(t, job.samples, job.s, job.pn, job.rv, job.e, stored, job.mod)
    store, decisions = hb.core.samples[job.ctx], hb.core.decisions[job.ctx]
    for col in range(t.n):
        if job.mod != qam_unit.BPSK:
            check_qam_column(job, col, store[t.columns[col]], decisions.get(col), sums, counts, shortened)
            continue
        got = hb.shapes.unpack_samples(store[t.columns[col]])
        want = (sums[col] + [0] * (irb_unit.MBITS_MAX - m), counts[col], int(shortened[col]))
        assert got == want, f"{job}: column {col} samples {got}, expected {want}"
        hd = 0 if shortened[col] or counts[col] == 0 else sum(1 << i for i in range(m) if sums[col][i] > 0)
        assert decisions.get(col) == hd, f"{job}: column {col} decision {decisions.get(col)}, expected {hd}"
    return sums, counts


@cocotb.test()
async def urgent_beside_stalled_bulk(dut):
    # The bulk write-back is held with WREADY low while a whole urgent job runs on the other engine
    hb = await harq_bench(dut, 1200)
    bench = hb.bench
    names = TABLES[hb.lay.build]
    for n, stream in enumerate((False, True, True)):
        bulk = hb.job(names[n % len(names)], ctx=0, slot=0, harq_en=True, combine=True, rv=n)
        urgent = hb.job(names[(n + 1) % len(names)], ctx=1, slot=1, stream=stream, harq_en=n == 2, rv=3 - n)
        hb.store_process(bulk)
        q, rec_bytes = bulk.table.q, record_bits(bulk.table.q) // 8
        stored = unpack_process(q, process_words(q, hb.memory.read(bulk.base, bulk.table.n * rec_bytes)))
        hb.tables.update({0: bulk.table, 1: urgent.table})
        hb.job_now = None
        count, go_before, writes = len(hb.port.results), len(hb.core.go), len(hb.wr[0].requests)

        hb.wr[0].data_ready_p = 0.0
        hb.memory.write(bulk.src_addr, signed_bytes(bulk.samples))
        hb.port.job = bulk
        await bench.until(lambda: len(hb.wr[0].requests) > writes, JOB_TIMEOUT, f"write-back of {bulk}")

        hb.memory.write(urgent.src_addr, signed_bytes(urgent.samples))
        if stream:
            hb.stream.load(urgent)
        hb.port.job = urgent
        await bench.until(lambda: len(hb.port.results) > count, JOB_TIMEOUT, f"result of {urgent}")
        result = hb.port.results[-1]
        assert result["job"] is urgent and (result["error"], result["detail"]) == (0, 0), f"{urgent}: {result}"
        assert 0 in hb.port.active and not hb.wr[0].requests[-1].beat_cycles, \
            f"{bulk}: write-back moved while WREADY was low"
        assert [c for _, c in hb.core.go[go_before:]] == [0, 1], f"o_go pulses {hb.core.go[go_before:]}"
        check_core(hb, urgent)
        if stream:
            await bench.until(lambda: not hb.stream.beats, 300, f"stream packet of {urgent} consumed")
            hb.stream.stream_job = False

        # The bulk job then finishes with its own samples and write-back
        hb.wr[0].data_ready_p = 0.75
        await bench.until(lambda: len(hb.port.results) > count + 1, JOB_TIMEOUT, f"result of {bulk}")
        result = hb.port.results[-1]
        assert result["job"] is bulk and (result["error"], result["detail"]) == (0, 0), f"{bulk}: {result}"
        sums, counts = check_core(hb, bulk, stored)
        want = process_bytes(q, pack_process(q, sums, counts))
        assert bytes(hb.wr[0].requests[-1].data[:len(want)]) == want, f"{bulk}: write-back contents"
    hb.finish()


@cocotb.test()
async def stream_deadline(dut):
    # The deadline passes before the first beat, in mid-packet, with only the last beat left, and after it
    hb = await harq_bench(dut, 1300)
    names = TABLES[hb.lay.build]
    for n, where in enumerate(("start", "middle", "before_last", "after_last", "middle")):
        name = names[n % len(names)]
        table = load_table(CODES / f"{name}.json")
        combine = n in (0, 4)
        job = hb.job(name, ctx=1, stream=True, rv=n % 4, harq_en=combine, combine=combine)
        if combine:
            hb.store_process(job)
        beats = -(-job.e * job.m // 8)
        job.expire_at = {"start": 0, "middle": beats // 2, "before_last": beats - 1, "after_last": beats}[where]
        await hb.run(job)
        # A clean job on the same engine afterwards
        await hb.run(hb.job(name, ctx=1, stream=n % 2 == 0, rv=(n + 1) % 4))
    assert hb.checked == 6
    hb.finish()


@cocotb.test()
async def next_job_while_busy(dut):
    # Each engine takes one job at a time: a context's next job is offered while its previous one runs and
    # must wait until that job's result has been taken
    hb = await harq_bench(dut, 1400)
    bench = hb.bench
    names = TABLES[hb.lay.build]
    for n, ctx in enumerate((0, 1, 1, 0)):
        name = names[n % len(names)]
        first = hb.job(name, ctx=ctx, slot=0, harq_en=True, rv=n % 4)
        second = hb.job(names[(n + 1) % len(names)], ctx=ctx, slot=1, harq_en=n % 2 == 0, rv=(n + 2) % 4)
        hb.tables.update({0: first.table, 1: second.table})
        hb.job_now = None
        count = len(hb.port.results)
        for job in (first, second):
            hb.memory.write(job.src_addr, signed_bytes(job.samples))

        hb.port.job = first
        await bench.until(lambda: ctx in hb.port.active, 200, f"{first} taken")
        hb.port.job = second
        await bench.until(lambda: len(hb.port.results) > count, JOB_TIMEOUT, f"result of {first}")
        assert hb.port.results[-1]["job"] is first and hb.port.job is second, f"{second} taken before {first} ended"
        await bench.until(lambda: len(hb.port.results) > count + 1, JOB_TIMEOUT, f"result of {second}")
        for result, job in zip(hb.port.results[count:], (first, second)):
            assert result["job"] is job and (result["error"], result["detail"]) == (0, 0), f"{job}: {result}"
        check_core(hb, second)
    hb.finish()


@cocotb.test()
async def full_rate_intake(dut):
    # With every source beat offered back to back and the core always ready, the engine takes a memory beat
    # and a stream beat every cycle, for both fields. The samples are in the core (its go) within 18 cycles of
    # the last beat: the start target is 64 cycles and the core's go-to-first-row time is up to 46 cycles
    # (microarchitecture specification, Urgent start path).
    hb = await harq_bench(dut, 1500)
    bench = hb.bench
    hb.core.smp_ready_p, hb.core.init_ready_all = 1.0, True
    hb.stream.offer_p, hb.stream.hold_p = 1.0, 0.0
    for port in hb.rd:
        port.rsp_valid_p, port.latency = 1.0, (8, 8)
    for name in TABLES[hb.lay.build][:2]:
        for stream in (False, True):
            job = hb.job(name, ctx=1, stream=stream, rv=1)
            beats_before = len(hb.stream.beat_cycles) if stream else len(hb.rd[1].beat_cycles)
            go_before = len(hb.core.go)
            await hb.run(job)
            cycles = (hb.stream.beat_cycles if stream else hb.rd[1].beat_cycles)[beats_before:]
            beats = -(-job.e * job.m // (8 if stream else 16))
            source = "stream" if stream else "memory"
            assert len(cycles) == beats, f"{job}: {len(cycles)} {source} beats taken, expected {beats}"
            assert cycles[-1] - cycles[0] == beats - 1, \
                f"{job}: {beats} {source} beats taken over {cycles[-1] - cycles[0] + 1} cycles"
            go = hb.core.go[go_before][0]
            assert go - cycles[-1] <= 18, f"{job}: go {go - cycles[-1]} cycles after the last {source} beat"
            dut._log.info("%s: %d beats in %d cycles, go %d cycles after the last beat", job, beats,
                              cycles[-1] - cycles[0] + 1, go - cycles[-1])
    hb.finish()


@cocotb.test()
async def record_read_waits_for_core(dut):
    # While the core cannot take a combining job's columns, the engine does not request the stored record, so
    # its data never waits in the read buffer (microarchitecture specification, irb_harq)
    hb = await harq_bench(dut, 1600)
    bench = hb.bench
    names = TABLES[hb.lay.build]
    for n, (ctx, stream) in enumerate(((1, False), (1, True), (0, False))):
        job = hb.job(names[n % len(names)], ctx=ctx, stream=stream, harq_en=True, combine=True, rv=n)
        hb.store_process(job)
        reads = len(hb.rd[ctx].requests)
        hb.core.init_mask = ((1 << CTX_N) - 1) & ~(1 << ctx)
        task = cocotb.start_soon(hb.run(job))
        await bench.until(lambda: ctx in hb.port.active, 200, f"{job} taken")
        await bench.cycles(300)
        assert len(hb.rd[ctx].requests) == reads, f"{job}: {hb.rd[ctx].requests[reads:]} requested while the core " \
            "could not take the job"
        hb.core.init_mask = (1 << CTX_N) - 1
        await task
    hb.finish()


def set_full_rate(hb, full):
    hb.core.smp_ready_p, hb.core.init_ready_all = (1.0, True) if full else (0.8, False)
    hb.stream.offer_p, hb.stream.hold_p = (1.0, 0.0) if full else (0.85, 0.3)
    for port in hb.rd:
        port.rsp_valid_p, port.latency = (1.0, (8, 8)) if full else (0.75, (6, 20))


@cocotb.test()
async def column_repeats(dut):
    # Circular buffers of 2 to 12 positions bring a column back one, two and more accumulator operations
    # after its last add, which is inside the read-modify-write pipeline. Every job combines with a stored
    # process and repeats the buffer several times, with the sources at full rate and stalling.
    hb = await harq_bench(dut, 1700)
    for name in TABLES[hb.lay.build][:2]:
        table = load_table(CODES / f"{name}.json")
        for ncb in range(2, 13):
            for full in (True, False):
                set_full_rate(hb, full)
                info = hb.rng.randint(1, min(ncb - 1, table.k))
                s, pn = table.k - info, table.m - (ncb - info)
                stream = hb.rng.random() < 0.5
                ctx = 1 if stream else hb.rng.randrange(2)
                e = hb.rng.randint(3 * ncb, 8 * ncb)
                job = hb.job(name, ctx=ctx, stream=stream, s=s, pn=pn, rv=hb.rng.randrange(4), e=e,
                             harq_en=True, combine=True)
                assert len(circular_buffer(table, s, pn)) == ncb
                hb.store_process(job)
                await hb.run(job)
    set_full_rate(hb, False)
    assert hb.checked == 2 * 11 * len(TABLES[hb.lay.build][:2])
    hb.finish()


@cocotb.test()
async def memory_deadline(dut):
    # irb_host ends a memory job with DEADLINE_PASSED before its go, at each point of its sample stage and with
    # slow read data. The engine makes no further read, drops the beats still due, writes no record back and
    # gives its result, and the next job of the context, on the same process, follows at once. A deadline
    # after the go changes nothing.
    hb = await harq_bench(dut, 1800)
    names = TABLES[hb.lay.build]
    for port in hb.rd:
        port.rsp_valid_p, port.latency = 0.3, (20, 40)
    cases = (("start", True), ("record_request", True), ("records", True), ("sample_request", True),
             ("samples", True), ("samples", False), ("all_beats", False), ("writes_held", True),
             ("after_go", True))
    for n, (where, combine) in enumerate(cases):
        for ctx in (0, 1):
            name = names[(n + ctx) % len(names)]
            job = hb.job(name, ctx=ctx, harq_en=True, combine=combine, rv=(n + ctx) % 4)
            if combine:
                hb.store_process(job)
            rec_length = job.table.n * record_bits(job.table.q) // 8
            records = beat_count(rec_length) if combine else 0
            samples = beat_count(job.e * job.m)
            reads = int(combine)
            job.passed_at = {"start": (0, 0, 0), "record_request": (1, 0, 0), "records": (1, records // 2, 0),
                             "sample_request": (2, records, 0), "samples": (reads + 1, records + samples // 2, 0),
                             "all_beats": (reads + 1, records + samples, 0),
                             "writes_held": (reads + 1, records + samples, 20), "after_go": "go"}[where]
            before = hb.memory.read(job.base, rec_length)
            await hb.run(job)
            result = hb.port.results[-1]
            if where == "after_go":
                assert hb.wr[ctx].requests and hb.wr[ctx].requests[-1].addr == job.base, f"{job}: no write-back"
            else:
                assert hb.memory.read(job.base, rec_length) == before, f"{job}: record written after its deadline"
                assert job.passed_cycle is not None, f"{job}: deadline never raised"
                last_beat = max([job.passed_cycle] + hb.rd[ctx].beat_cycles[job.rd_base[1]:])
                if where in ("sample_request", "samples", "all_beats", "writes_held"):
                    assert result["cycle"] - last_beat <= 64, \
                        f"{job}: result {result['cycle'] - last_beat} cycles after its deadline and last beat"
                    # Only the columns already in the accumulator and the core-write queues reach the core
                    written = (hb.core.last_write[ctx] or 0) - job.passed_cycle
                    assert written <= 40, f"{job}: samples written to the core {written} cycles after its deadline"
            await hb.run(hb.job(name, ctx=ctx, harq_en=True, combine=True, base=job.base, rv=n % 4))
    for port in hb.rd:
        port.rsp_valid_p, port.latency = 0.75, (6, 20)
    assert hb.checked == 4 * len(cases)
    hb.finish()


# Symbol-level demapping

def qam_cases(lay):
    """(table name, modulation) of every QAM modulation of the build's first two tables."""
    cases = []
    for name in TABLES[lay.build][:2]:
        q = load_table(CODES / f"{name}.json").q
        cases += [(name, mod) for mod in qam_unit.mods_of(q) if mod != qam_unit.BPSK]
    return cases


def store_qam_process(hb, job, sums=None, counts=None, junk=False):
    """A stored process in the QAM layout, random within the 12-bit sums unless given.

    With junk the bits between the last sum and the count are random, which the write-back must clear.
    """
    q, n, d = job.table.q, job.table.n, job.d
    rng = hb.rng
    if sums is None:
        sums = [[rng.choice([rng.randint(-1905, 1905), rng.randint(-300, 300), qam_unit.QSUM_MAX, qam_unit.QSUM_MIN])
                 for _ in range(d)] for _ in range(n)]
    if counts is None:
        counts = [rng.randint(0, COUNT_MAX) for _ in range(n)]
    words = pack_process(q, sums, counts, job.mod)
    if junk:
        low = 12 * d
        top = 60 if q == 64 else 80
        words = [w | rng.getrandbits(top - low) << low for w in words]
    hb.memory.write(job.base, process_bytes(q, words))


def level_samples(rng, q, mod, e, levels=None, noise=0):
    """E D samples at the given level of every dimension (random levels if None), with uniform noise."""
    b, amp = qam_unit.MOD_BITS[mod], qam_unit.MOD_AMP[mod]
    out = []
    for _ in range(e * qam_unit.dims(q, mod)):
        level = rng.randrange(1 << b) if levels is None else rng.choice(levels)
        out.append(max(-128, min(127, (2 * level - (1 << b) + 1) * amp + rng.randint(-noise, noise))))
    return out


@cocotb.test()
async def qam_intake(dut):
    # Every QAM modulation of the build's fields, from memory and the stream, with and without combining
    hb = await harq_bench(dut, 1900)
    cases = qam_cases(hb.lay)
    for n, (name, mod) in enumerate(cases * 4):
        table = load_table(CODES / f"{name}.json")
        s, pn, e = random_shape(hb.rng, table)
        stream = n % 2 == 1
        combine = n % 3 != 1
        job = hb.job(name, ctx=1 if stream else (n // 2) % 2, stream=stream, s=s, pn=pn, rv=n % 4, e=e,
                     harq_en=combine or n % 2 == 0, combine=combine, mod=mod, proc=4 + mod)
        if combine:
            store_qam_process(hb, job)
        await hb.run(job)
    assert hb.checked == 4 * len(cases)
    hb.finish()


@cocotb.test()
async def qam_record_upper_bits(dut):
    # Stored records with ones between the last QAM sum and the count: the write-back has zeros there
    # (microarchitecture specification, Rate matching)
    hb = await harq_bench(dut, 1950)
    for n, (name, mod) in enumerate(qam_cases(hb.lay)):
        job = hb.job(name, ctx=n % 2, rv=n % 4, harq_en=True, combine=True, mod=mod, proc=4 + mod)
        store_qam_process(hb, job, junk=True)
        await hb.run(job)
    hb.finish()


@cocotb.test()
async def qam_count_stop(dut):
    # Noiseless outer levels from stored counts of 11 to 15: the count stops at 15 and a QAM
    # transmission onto a full count adds nothing, so the sums stay 15 times the level. Then a noisy
    # combining chain over the four redundancy versions, from the stream and memory, reaches 15 as well.
    hb = await harq_bench(dut, 2000)
    for name, mod in qam_cases(hb.lay):
        table = load_table(CODES / f"{name}.json")
        q, n = table.q, table.n
        b, amp = qam_unit.MOD_BITS[mod], qam_unit.MOD_AMP[mod]
        ncb = len(circular_buffer(table, 0, 0))
        outer = (1 << b) - 1
        e = 4 * ncb + 5
        job = hb.job(name, ctx=0, e=e, samples=level_samples(hb.rng, q, mod, e, [0, outer]), harq_en=True,
                     combine=True, mod=mod, proc=4 + mod)
        d = job.d
        counts = [hb.rng.choice([11, 12, 13, 14, 15, 15]) for _ in range(n)]
        sums = [[c * (2 * hb.rng.choice([0, outer]) - outer) * amp for _ in range(d)] for c in counts]
        store_qam_process(hb, job, sums, counts)
        sums, counts = await hb.run(job)
        assert all(c == COUNT_MAX for c in counts), f"{job}: counts below 15 after four passes"
        magnitude = COUNT_MAX * outer * amp
        assert any(abs(v) == magnitude for s in sums for v in s), f"{job}: no sum at 15 times the outer level"

        # Retransmission on full counts, from the stream
        await hb.run(hb.job(name, ctx=1, stream=True, rv=2, e=ncb, samples=level_samples(hb.rng, q, mod, ncb),
                            harq_en=True, combine=True, base=job.base, mod=mod, proc=4 + mod))

        # Noisy chain from a fresh process
        first = hb.job(name, ctx=0, rv=0, e=5 * ncb, samples=level_samples(hb.rng, q, mod, 5 * ncb, noise=30),
                       harq_en=True, mod=mod, proc=4 + mod)
        await hb.run(first)
        for rv, stream in ((1, True), (2, False), (3, True)):
            e = 4 * ncb + hb.rng.randrange(ncb)
            sums, counts = await hb.run(hb.job(name, ctx=1 if stream else 0, stream=stream, rv=rv, e=e,
                                               samples=level_samples(hb.rng, q, mod, e, noise=30), harq_en=True,
                                               combine=True, base=first.base, mod=mod, proc=4 + mod))
        assert all(c == COUNT_MAX for c in counts), f"{name} MOD {mod}: chain counts {sorted(set(counts))}"
    hb.finish()


@cocotb.test()
async def qam_saturation(dut):
    # Stored sums at the ends of 12 bits with counts below 15, then loud samples: each addition saturates
    hb = await harq_bench(dut, 2100)
    for name, mod in qam_cases(hb.lay):
        table = load_table(CODES / f"{name}.json")
        ncb = len(circular_buffer(table, 0, 0))
        d = qam_unit.dims(table.q, mod)
        e = 2 * ncb + 3
        loud = [hb.rng.choice([127, -128, 127, -128, hb.rng.randint(-128, 127)]) for _ in range(e * d)]
        job = hb.job(name, ctx=hb.rng.randrange(2), e=e, samples=loud, harq_en=True, combine=True, mod=mod,
                     proc=4 + mod)
        store_qam_process(hb, job, sums=[[hb.rng.choice([qam_unit.QSUM_MAX, qam_unit.QSUM_MIN, 2000, -2000, 1905])
                                          for _ in range(d)] for _ in range(table.n)],
                          counts=[hb.rng.choice([1, 7, 13, 14]) for _ in range(table.n)])
        sums, counts = await hb.run(job)
        values = {v for s in sums for v in s}
        assert qam_unit.QSUM_MAX in values and qam_unit.QSUM_MIN in values, f"{job}: no saturated sum"
    hb.finish()


@cocotb.test()
async def qam_job_errors(dut):
    # FIELD 8 on a reserved MOD and on 64-QAM with a GF(256) table, before any read, with the lower FIELD
    # details winning; LENGTH for a QAM job whose SRC_LEN counts BPSK samples. A clean QAM job follows each.
    hb = await harq_bench(dut, 2200)
    names = TABLES[hb.lay.build]
    cases = [(names[0], dict(mod=3)), (names[0], dict(mod=3, ctx=1, stream=True)),
             (names[0], dict(mod=3, s=10_000)), (names[0], dict(mod=3, stream=True, ctx=0)),
             (names[0], dict(mod=3, max_iter=0)), (names[0], dict(mod=qam_unit.QAM64, src_len="bpsk")),
             (names[0], dict(mod=qam_unit.QAM16, src_len="bpsk"))]
    if "c256_106_large" in names:
        cases += [("c256_106_large", dict(mod=qam_unit.QAM64)), ("c256_106_large", dict(mod=3, ctx=1, stream=True)),
                  ("c256_106_large", dict(mod=qam_unit.QAM64, combine=True, harq_en=True)),
                  ("c256_106_large", dict(mod=qam_unit.QAM16, src_len="bpsk"))]
    for name, case in cases:
        case = dict(case)
        table = load_table(CODES / f"{name}.json")
        src_len = case.pop("src_len", None)
        if case.get("s") == 10_000:
            case["s"] = table.k
        job = hb.job(name, **{"ctx": 0, "proc": 7, **case})
        if src_len == "bpsk":
            job.src_len = job.e * job.m
        await hb.run(job)
        assert hb.port.results[-1]["error"] != 0, f"{job}: no error"
        mod = qam_unit.QAM16
        await hb.run(hb.job(name, ctx=hb.rng.randrange(2), harq_en=True, rv=hb.rng.randrange(4), mod=mod,
                            proc=4 + mod))
    hb.finish()


@cocotb.test()
async def qam_mod_state(dut):
    # Each process's modulation state: unknown after reset and after a HARQ_BASE write of that process, set by
    # a write-back that completes, unknown after one that fails, and unknown when a HARQ_BASE write meets the
    # write-back's end or follows it. A combining job against a known, different modulation ends with FIELD 9
    # before any read (checked by run).
    hb = await harq_bench(dut, 2300)
    bench = hb.bench
    name = TABLES[hb.lay.build][0]
    BPSK, QAM16, QAM64 = qam_unit.BPSK, qam_unit.QAM16, qam_unit.QAM64
    base = hb.place(load_table(CODES / f"{name}.json").n * 8, align=16)
    other = hb.place(load_table(CODES / f"{name}.json").n * 8, align=16)
    layout = {}

    async def job(mod, proc=3, combine=True, expect=None, **kwargs):
        # A combining job whose stored record was written in another layout gets a zeroed buffer, as software
        # would give it after a HARQ_BASE write, so that only the state decides the outcome
        address = base if proc == 3 else other
        if combine and layout.get(address) != mod:
            hb.memory.write(address, bytes(load_table(CODES / f"{name}.json").n * 8))
            layout[address] = mod
        kwargs.setdefault("ctx", hb.rng.randrange(2))
        job = hb.job(name, harq_en=True, combine=combine, mod=mod, proc=proc, base=address,
                     rv=hb.rng.randrange(4), **kwargs)
        dut._log.info("process %d state %s: %s", proc, hb.procs.states.state[proc], job)
        await hb.run(job)
        if hb.port.results[-1]["error"] == 0:
            layout[address] = mod
        seen = (hb.port.results[-1]["error"], hb.port.results[-1]["detail"])
        if expect is not None:
            assert seen == expect, f"{job}: error/detail {seen}, expected {expect}"
        return job

    async def base_write(proc):
        hb.procs.pulses[bench.cycle + 2] = 1 << proc
        await bench.cycles(4)

    field9 = (ERR_FIELD, DETAIL_MOD_STATE)
    await job(QAM16, expect=(0, 0))
    await job(QAM64, expect=field9)
    await job(BPSK, ctx=1, stream=True, expect=field9)
    await job(QAM64, combine=False, expect=(0, 0))
    await job(QAM64, ctx=1, stream=True, expect=(0, 0))
    await job(QAM16, proc=5, combine=False, expect=(0, 0))

    # A HARQ_BASE write of another process leaves this one known
    await base_write(5)
    await job(BPSK, expect=field9)
    await job(QAM64, proc=5, expect=(0, 0))
    await base_write(3)
    await job(BPSK, expect=(0, 0))
    await job(QAM16, expect=field9)

    # A failed write-back makes the state unknown
    failing = hb.job(name, ctx=0, harq_en=True, mod=QAM16, proc=3, base=base)
    failing.write_fault = True
    await hb.run(failing)
    layout[base] = None
    assert hb.port.results[-1]["error"] == ERR_WRITE
    await job(QAM64, expect=(0, 0))
    await job(QAM16, expect=field9)

    # A HARQ_BASE write in the cycle of the write-back's end, and one cycle after it
    for after in (0, 1):
        hb.procs.watch = (hb.wr[0], base, 3, after)
        await job(QAM16, combine=False, ctx=0, expect=(0, 0))
        assert hb.procs.watch is None, "no HARQ_BASE write met the write-back's end"
        await job(QAM64, expect=(0, 0))

    # Reset makes every state unknown
    await job(BPSK, proc=5, combine=False, expect=(0, 0))
    await bench.reset(2)
    await job(QAM16, proc=5, expect=(0, 0))
    await job(QAM64, proc=3, expect=(0, 0))
    hb.finish()


@cocotb.test()
async def qam_sample_read_error(dut):
    # A QAM job whose sample read ends in an error reports READ 3 and leaves the stored process and its
    # modulation state as they were, and the next job of the context runs
    hb = await harq_bench(dut, 2400)
    for n, (name, mod) in enumerate(qam_cases(hb.lay)):
        ctx = n % 2
        first = hb.job(name, ctx=ctx, harq_en=True, mod=mod, proc=8 + mod)
        await hb.run(first)
        short = hb.job(name, ctx=ctx, harq_en=True, combine=True, mod=mod, proc=8 + mod, base=first.base)
        short.read_fault = ("samples", n % 2)
        rec_length = first.table.n * record_bits(first.table.q) // 8
        before = hb.memory.read(first.base, rec_length)
        await hb.run(short)
        assert hb.memory.read(first.base, rec_length) == before, f"{short}: process changed after a read error"
        other = qam_unit.QAM16 if mod != qam_unit.QAM16 else qam_unit.BPSK
        await hb.run(hb.job(name, ctx=ctx, harq_en=True, combine=True, mod=other, proc=8 + mod, base=first.base))
        assert hb.port.results[-1]["detail"] == DETAIL_MOD_STATE, "modulation state changed by a read error"
    hb.finish()


# An RTL assertion can stop the simulator here, so this test runs last
@cocotb.test()
async def empty_buffer_job_then_clean_job(dut):
    hb = await harq_bench(dut, 1100)
    name = TABLES[hb.lay.build][0]
    table = load_table(CODES / f"{name}.json")
    await hb.run(hb.job(name, ctx=1, s=table.k, pn=table.m))
    await hb.run(hb.job(name, ctx=1, s=38, pn=34, e=70, harq_en=True))
    hb.finish()


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_harq(build):
    irb_unit.run("irb_harq", build, "test_harq")
